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
from a random two-state value, with assertions on.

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
clear_timing           Reset to first output and the 2,048-cycle histogram clear
reset_mid_traffic      rst_n alone in mid-traffic and in calibrations, then a register and a window
                       access in init cycle 0
reset_outputs          Outputs low and no APB transfer from the first cycle of rst_n
host_commit            Host load of the spare, immediate and boundary commits, revert, cancel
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
hist_reads             Histogram window reads during accumulation, each costing one word
random_commits         Host commits of partly loaded tables under full traffic with resets and
                       register traffic (about 40 commits a seed)
commits_200            At least 200 commits a seed (host loads, reverts, cancels with re-commit or
                       DISCARD, relative calibrations of 2^10 to 2^12 words) at every commit
                       policy under full traffic, with register traffic, window reads, rst_n pulses
                       and calibration resets. Latency 6 on every word. cal_ack delays are not
                       exercised while absolute mode is not built.
apb_errors             PSLVERR cases, byte strobes, reset values, the interrupt pin
overrange_cal          Overrange handling mode 1 in a clipping record
spare_access           Host access to the spare while the build owns it
spurs                  A round over the 16 sub-ADCs (2^16-word records) with sine captures
                       before and after it, every live table read back at the end. Full length in
                       ``make spurs-acceptance``.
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
reset. ``commits_200`` and the NumPy tests are left out, the first because it takes over five minutes a
seed under coverage. The target fails unless every run passes, at least 90% of the RTL's lines and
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

The longest record (2^32 words) cannot be simulated at 32-bit bins, so the saturation point is met in
the hist bench, whose narrow bins saturate within a 2^14-word record.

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

``make coverage`` on the RTL with absolute mode took 8 minutes at ``JOBS=2``, builds included. The
solve bench does not build in Verilator, which refuses its ``%+0d`` format, so that run fails and
the target fails with it:

=========== ================== ==================
Unit        Lines              Branches
=========== ================== ==================
build       345 of 373 (92.5%) 95 of 108 (88.0%)
correct     69 of 69 (100%)    22 of 22 (100%)
cosine      2 of 2 (100%)      none
hist        187 of 187 (100%)  48 of 48 (100%)
ingress     89 of 90 (98.9%)   31 of 32 (96.9%)
ram         14 of 14 (100%)    10 of 10 (100%)
regs        320 of 320 (100%)  52 of 52 (100%)
seq         279 of 281 (99.3%) 108 of 110 (98.2%)
solve       573 of 640 (89.5%) 191 of 226 (84.5%)
sync        5 of 5 (100%)      2 of 2 (100%)
tables      179 of 179 (100%)  46 of 46 (100%)
Total       2062 of 2160       605 of 656
            (95.5%)            (92.2%)
=========== ================== ==================

Every cover point is hit. The solver (89.5% of lines, 84.5% of branches) and the build (88.0% of
branches) fall short of 90% because only the solve bench reaches their absolute-mode paths: the
sine fit and its prepass in ``ost_solve_sine``, the prepass and curve states of ``ost_solve``, the
curve pass of ``ost_build_curve`` and the absolute entries of ``ost_build``. With the two format
strings changed to ``%0d`` in a copy of the tree, the solve bench passes in Verilator and the totals
are 99.6% of lines and 99.4% of branches, every unit at 98.9% or more.

The lines left uncovered in that run are the carry of the word index into its upper half
(``ost_ingress``, after 2^24 words), the SPARE_BUSY end of a calibration whose arming is refused
(``ost_seq``, met only by a calibration reset in the arming cycle, which then reports RESET_ABORT), a
drain that waits for busy readers (``ost_solve``) and two clamps of the entry calculation
(``ost_build_entry``).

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

``make spurs-margin`` runs the round of the requirements at the default record of 2^30 words on the
model alone, on 100 random plants of the same kind, under random broadband input. The driver
(``dv/model/ost_margin.cpp``) draws each histogram from the plant's code probabilities instead of
sample by sample. The words whose reference is the target itself put one sample into both
histograms, so that share is drawn once and added to both. The captures and the measurement are
those of the acceptance run, and the run fails if the worst plant falls short of 20 dB on either
figure.

Not yet run
===========

Formal proofs and the other full-length acceptance runs of the requirements are not part of the
flow yet. They are listed with the known issues in the README.
