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
``random_commits``, ``apb_errors``, ``reset_outputs`` and ``reset_first_access`` run on it. The init sweep and the histogram clear then take
one cycle a table word. Every window read is held to its bound: 8 cycles for a table, 2,072 for a
histogram, and the end of the init sweep plus the bound when it meets the sweep. Tests that know no
clear is running hold histogram reads to 24 cycles.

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
reset_phases           rst_n and the calibration reset, each alone, in CLEAR, ACCUMULATE, STATS,
                       at five cycles around the build's claim, in SOLVE, in WAIT_COMMIT at both
                       policies and from one cycle before the commit word to two after its
                       selection. Each is followed in its first cycle by a register read, a table
                       or histogram read, a command or a spare write, and checked for the result,
                       the spare's classification, the map, the tables and the histograms
reset_first_access     rst_n of 1 to 4 cycles in mid-traffic, then each access kind with its access
                       phase in init cycle 0 and in init cycle 1
reset_outputs          Outputs low and no APB transfer from the first cycle of rst_n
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
                       DISCARD, relative calibrations of 2^10 to 2^12 words) at every commit
                       policy under full traffic, with register traffic, window reads, rst_n pulses
                       and calibration resets. Latency 6 on every word. cal_ack delays are not
                       exercised while absolute mode is not built.
apb_errors             PSLVERR cases, byte strobes, reset values, the interrupt pin
overrange_cal          Overrange handling mode 1 in a clipping record
spare_access           Host writes to the spare in every spare state (PSLVERR and no change where
                       refused), and spare reads during a build, each the old word or the built one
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

Mutants
=======

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line test bugs, drawn once across the units, half
in control logic. ``make mutants`` plants each in a copy of the RTL and runs the tests named in its
row. A build error or a wall-clock time-out is not a kill. The testbench's cycle watchdog is.

Formal
======

``make formal`` proves the correction path and the histograms at the small size: 4 lanes and so 5
tables, 6-bit codes (32 words a table) and, for the histograms, 3-bit bins. The proofs run in
SymbiYosys on the SystemVerilog frontend of Yosys. Each is an sby task in ``dv/formal/``, and the
target fails unless every task reports PASS, so a failed, undecided or timed-out proof (600 s each)
fails it. Results go to ``build/formal/summary.txt``. The whole target took 83 s on 2
cores.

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

The memories are abstracted. ``dv/formal/ram/`` holds stand-ins for ``ost_ram_sp`` and
``ost_ram_1r1w`` that keep one word, at an address that the solver chooses freely in the first
cycle and that is the same in every memory of a harness. A read of that word returns what was
written to it, with the old data on a read of the word being written, as in the macro models. Any
other read returns a free value. A property about the watched word therefore holds for every word.
The sum proof keeps every word instead (``dv/formal/ram_image/``), so that it can add them up.

Properties
----------

Each property below is an immediate assertion in a harness and is also written as a concurrent
assertion in the bound checker of its unit, which runs in every simulation.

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
           waiting cycle outside a clear.
sum        Outside a clear, the sum of all bins of each histogram, with the       hist
           write in flight applied, equals the accepted count. At 4-bit codes,
           because 6-bit codes were not decided within 400 s.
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
cover       smtbmc, yices     Bounded, 48 steps (path) and 72 steps (histograms)
=========== ================= =====================================================================

The lookup task assumes the spare properties, which the spare task proves on the same harness
without that assumption. The count task carries helper assertions that the induction needs: the
pipeline tags of host and record ops agree with the stages of both pipelines, the clear has zeroed
the watched word once it has passed it, and every op on the watched word in h2, h3 and the two write
stages holds the word as the ops before it left it (``ost_hist_pipe_formal``, bound to
``ost_hist_pipe``). The sum task carries the same helpers for every word
(``ost_hist_pipe_image_formal``), and the select task relates the timeout count and the boundary
memory of ost_ingress to the rule. The cover tasks show that the assumptions leave the interesting
cases reachable: a marked word with a watched entry after a commit, a write into the retired table
as the fence ends, a bin filled to saturation and then refusing a word, a window read of a counted
bin, selections by the timeout and by a remembered pulse, and each wait at its bound.

Each proof was seen to fail on a fault planted in a copy of the RTL: the entry half taken from the
wrong code bit, the table address taken from the wrong code bits, the marker taken from the
candidate instead of the selection, a remembered pulse ignored, a timeout one cycle short, no fence
after a commit, the retired table left live, no write forwarding from the second write stage, no
forwarding of the op ahead in h3, the saturation check on the wrong bin, an accept that ignores the
reference histogram, a host read given the build's address or the build's table, a host read granted
against a write, and host-copy writes that never yield to a waiting read. The k-induction tasks
report such a fault as undecided rather than with a trace, because their base case is shorter than
reset and init sweep, and that fails the target too. A fence of one cycle instead of 4 still passes,
because the last word that reads the retired table is issued in the selection cycle, so the fence of
4 has 3 cycles of margin.

What the proofs leave out
-------------------------

* Production sizes (16 lanes, 12-bit codes, 32-bit bins) and the macros themselves. The direct
  sum of every bin is proven at 4-bit codes only, and at 6-bit codes through the bin proof.
* The content of the tables against the model. The lookup proof ties each sample to the lane copy
  of its table, the reads proof ties the lane copy to the host copy, and simulation ties both to
  the model's table.
* ost_seq, ost_regs, ost_solve and ost_build. Scheduler operations and window requests are free
  inputs, and the register stage around the window is added by hand above.
* Overrange handling, slot order, the reference LFSR, the taps and the output overrange bits.
* Solver reads of the histograms, and window reads that meet a clear (the 2,072-cycle bound).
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

Not yet run
===========

Line and branch coverage and the other full-length acceptance runs of the requirements are not
part of the flow yet. They are listed with the known issues in the README.
