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
                    multi-tone, sine, constant and raw random inputs, all on seeded generators.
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
spurs                  A round with sine captures before and after, for the spur measurement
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

Not yet run
===========

Formal proofs, line and branch coverage, and the full-length acceptance runs of the requirements
are not part of the flow yet. They are listed with the known issues in the README.
