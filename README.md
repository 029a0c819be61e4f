# Ostrich-CAL

Ostrich-CAL is a background INL calibration engine for one channel of a 16-way time-interleaved
12-bit ADC at 575 MHz. The repository also holds its first companion block, the skew calibrator
(section *Skew calibrator* below), which is usable alone. Every sample is corrected through its sub-ADC's table, while one sub-ADC at a
time is measured with code-density histograms and a new table is built into a spare and swapped in at
one sample index. The ports and registers are specified in *Ostrich-CAL interface reference*, the
arithmetic in *Ostrich-CAL numerics* and the structure in *Ostrich-CAL architecture*, all in `doc/`.

## Block diagram

```
                +-------------+  word   +-------------+ samples  m_axis_tdata
 adc_code ----->| ost_ingress |-------->| ost_correct |--------> m_axis_tuser
 adc_overrange  |  order, LFSR|         |  crossbar,  |          m_axis_tvalid
 acq_boundary ->|  index, taps|         |  marker     |
                +------+------+         +------+------+
                       | taps                  | lane reads, map
                       v                       v
                +-------------+         +-------------+
                |  ost_hist   |         | ost_tables  |  17 tables, map,
                |  target and |         |  spare,     |  generations
                |  reference  |         |  commits    |
                +------+------+         +------^------+
                       | bins                  | spare writes
                       v                       |
                +-------------+ matches +------+------+
                |  ost_solve  |-------->|  ost_build  |  common curve,
                |  divider,   | levels  |  checks,    |  clamp
                |  sine path  |         |  curve pass |
                +-------------+         +-------------+
                       ^   control             ^
                +------+-----------------------+------+
 cal_req <------|  ost_seq (scheduler, handshake)     |
 cal_ack ------>|  ost_regs (APB4 registers, windows) |<----> APB4, irq
                +-------------------------------------+
```

## Features

- 16 samples a clock corrected through 17 tables of 4,096 12.4 entries, in 6 cycles for every slot,
  never stalled, with the sub-ADC order programmable and applied at one word.
- Hitless commits: the spare table is swapped in at one word for all slots, immediately with a
  marker or at the next acquisition-boundary pulse (a pulse between valid words included), with a
  boundary timeout, host cancel, revert and discard. `m_axis_tuser` carries the marker, the map
  generation and the overrange bits.
- Relative background calibration on the user's signal: target and reference histograms of raw
  codes (reference sub-ADC from a 16-bit LFSR), a statistics pass with its checks, two-pointer
  matching with an exact pipelined divider, the common curve, carried-over entries shifted at both
  seams, monotonic clamp and the INL check, built into the spare and committed.
- Absolute calibration on the calibration sine: the cal_req/cal_ack handshake with its guard window
  and timeouts, the sine code-density method (phase quotient, a 1,024-entry interpolated cosine
  table, endpoint gain and offset of the ensemble) and a curve pass that writes the common curve, so
  that later relative rounds stay on the absolute scale.
- Ten refusal codes checked in a fixed order, each leaving the map and every live table unchanged.
  Rounds over a lane mask, single or continuous.
- Histograms of 4,096 32-bit bins in lockstep read-modify-write pipelines with forwarding and
  saturation, 33-bit accepted, eligible and overrange counts.
- APB4 registers, table and histogram windows readable while samples stream, factory load into the
  spare, commands with status codes, level interrupt, and a C register header (`sw/ost_regs.h`).
- Parameterized by lanes and code width. The small instance (4 lanes, 5 tables, 6-bit codes) is
  linted, runs top-level tests and carries the formal proofs.

## Measured results

This is release 1.1. Every feature of the requirements is in, every acceptance figure is measured,
and no data corruption or hang is known. The limits that remain are under Known issues. Each figure
names the make target that measured it. The requirements' figures come first. Synthesis figures are for the ASAP7 slow corner (RVT SS libraries) at 575 MHz, by the
estimate of layout that synthesis makes, with 50 ps of setup uncertainty held back for the layout.
Layout figures are for the whole block after routing and extraction, at the WC (SS, 0.63 V, 100 C)
and BC (FF, 0.77 V, 25 C) corners, with the same 50 ps.

| Requirement | Measured | Target |
|---|---|---|
| 200 random commits under full traffic, with APB writes, cal_ack delays and resets: every sample equals the model's lookup, latency at most 8 cycles and the same for every lane | Every output word equal to the model's lookup in the table of record, latency 6 on every slot before and after each commit, 200 commits on each of seeds 1, 2 and 3 with absolute calibrations, cal_ack delays and pauses, rst_n and calibration resets | `make test` (commits_200) |
| Relative: spurs at k fs/16 +/- fin fall by at least 20 dB after one round | On the RTL, 16 sub-ADCs with bows and steps up to 3 LSB and 0.5 LSB noise, 2^20-word records of a deterministic comb input, coherent 65,536-sample captures: largest spur 32.6 dB, summed spur power 35.5 dB (seed 1), worst of seeds 1 to 5 30.3 and 31.7 dB | `make spurs-acceptance` |
| The same under random broadband input, at the default 2^32-word record | Bit-exact model on histograms drawn from the plant's code probabilities, 100 random plants: largest spur worst 22.5 dB, median 30.5 dB, summed spur power worst 24.3 dB, median 31.3 dB (over 1,000 plants the worst is 22.4 dB) | `make spurs-margin` |
| Absolute: residual INL at most 0.25 LSB outside the outer 2% of codes, 2^24 samples a lane, 0.5 LSB noise | 0.063 LSB on the worst of 16 sub-ADCs, every table bit for bit against the model | `make absolute-acceptance` |
| Absolute: NumPy floating-point model of the levels within 1/16 LSB of the RTL | 0.038 LSB | `make absolute-acceptance` |
| Absolute, with the sine switched in only in cal_ack windows as during holdoff: residual INL at most 0.25 LSB, NumPy model within 1/16 LSB | With a sine at 0.102 cycles a word, the edge of the interface reference's condition for gated records: 0.244 LSB on the worst of 16 sub-ADCs (median 0.114 LSB), NumPy model within 0.042 LSB, each 2^24-word record in about 4,200 windows of 2,000 to 6,000 cycles, every table bit for bit against the model. A sine outside the condition misses (Known issues) | `make absolute-acceptance-gated ABSOLUTE_GOLDEN_MULTIPLE=1403` |
| Refusals: locked tone, small amplitude, hard clipping, missing code, non-monotonic result, reset during a build, each leaving map and tables unchanged with its own code | Each refused with its own code and the map and every live table read back unchanged, in relative and absolute mode | `make test` (refusals, abs_refusals) |
| Solve within 16,384 cycles a sub-ADC after accumulation | Relative: about 10,450 cycles with the host slot, at most 11,455 with random stalls. Absolute: 11,071 cycles to the arming, curve pass included, with histogram reads back to back | `make unit-solve`, `make test` (abs_budget) |
| Host reads any table or histogram while samples stream, factory load, revert | Every window read against the model and within its bound, spare writes in all six states, reverts and back | `make test` (hist_reads, spare_access, identity_commits, host_commit) |
| Each reset alone in mid-traffic, and an access in the first cycle after it | rst_n and the calibration reset in every calibration phase and around the selection cycle, each with five access kinds in the first cycle after; rst_n from the cycle in which cal_req rises, with cal_req high in the first reset cycle and low from the second | `make test` (reset_phases, reset_first_access, reset_cal_req) |
| 575 MHz on ASAP7, layout with no negative slack | Setup +110.1 ps at WC and +367.5 ps at BC, hold +8.6 ps at WC and +15.2 ps at BC. Paths from input to output ports: setup +194.2 ps at WC (`rst_n` to `m_axis_tvalid`), hold +95.5 ps at BC (`psel` to `pready`) | `make pnr` |
| Invariants proven by SymbiYosys at 4 lanes and 5 tables | 21 tasks pass in 12 minutes on 3 cores of a shared machine (the scheduler's progress task alone 710 s): every proof unbounded, the covers reached within their stated depths, the guard window, the taps and the bound on a window read through back-to-back clears included | `make formal` |
| 90% of lines and branches | 99.8% of lines (2,075 of 2,080), 99.4% of branches (634 of 638), every cover point hit, every run passing | `make coverage` |
| 30 mutants | 29 killed, 1 proven equivalent | `make mutants` |

| Further figure | Value | Target |
|---|---|---|
| Cells, of which registers | 70,059, of which 15,617 | `make synth` |
| Area | 139,550 um2, with 36 `fakeram7_2048x39` and 32 `fakeregfile_128x64` | `make synth` |
| Setup at 1,739 ps by the synthesis estimate | met with 17 ps to spare beyond the 50 ps uncertainty | `make synth` |
| Cells after layout (fill and tap cells left out) | 86,239, area 142,383 um2, die 595.6 um square | `make pnr` |
| Router violations, routed nets | 0, and 91,927 of 91,927 signal nets routed | `make pnr` |
| Netlist against RTL | equivalent, synthesized and routed, every macro compared at its pins | `make equivalence` |
| Top-level test on the synthesized netlist, from unknown register values | identity passes | `make gate-sim` |
| Register bits unknown after four clocks of reset | 12,712 in 175 registers, datapath registers and the registers' access state (`u_regs.primed_q`, `kind_q`, `error_q`), which takes the APB inputs in the last reset cycle | `make reset-check` |
| Control outputs in and after reset, from unknown values | low in the fourth reset cycle, known in the 16 idle cycles after it | `make reset-check` |
| Reset to first output | word presented in init cycle 2,048 appears in cycle 2,054 | `make test` (identity) |
| Histogram clear | 2,049 cycles, the record's first word being the one presented 2,051 cycles after the START command cycle | `make test` (clear_timing) |
| One-round spur fall, INL scaled by sin(2 pi i/16), exact histograms | 41.1 dB (a reference after correction gives 14.4 dB) | `make test` (plan_spur) |
| Common-curve drift over 100 relative rounds, 2^24-word records | 0.21 LSB rms (a reference after correction gives 5.7 LSB rms) | `make test` (plan_drift) |
| Spur fall at other records under random broadband input, worst and median of the largest spur over 20 plants | 2^26: 14.7 and 17.8 dB, 2^28: 18.3 and 23.4 dB, 2^30: 21.4 and 27.7 dB (100 plants) | `make spurs-margin SPUR_MARGIN_RECORD_LOG2=L` |

## Layout

The block is laid out whole, at full size, from one configuration (`syn/config.mk`) and one set of
constraints (`syn/ost_top.sdc`), although it exceeds 40,000 cells. The die is square and sized for
40% utilization, which the macros take almost entirely. The macros are placed by
`syn/macro_place.tcl` rather than by the macro placer. The tall table memories stand in a row along
the bottom and a row along the top, and the histogram memories in a row across the middle. Every
macro has its pins on one edge, so the macros stand back to back in pairs with each pin edge facing
a channel as wide as the row leaves (18.2 um across the middle and 21.9 um at the top and
bottom). M5 is blocked over each pin edge, because a via dropped onto one of the
histogram memories' pins needs an M4 patch that reaches the macro's own supply rails. Without that
blockage the router was left with about 3,600 violations at those pins.

Every port has a minimum and a maximum delay (5% and 25% of the period), `rst_n` included, and the
layout buffers the fan-out of `rst_n`. The port delays are set on a virtual clock of the same period,
which the layout gives the latency of its own clock tree, as if the registers beyond the ports sat
on a tree like this one. There are no timing exceptions.

The clock tree's skew is bounded at 150 ps. The virtual clock takes the soonest register arrival
and the latest early one, over both corners, as its latency, so a path from an input port to an
output port, such as `psel` to `pready` or `rst_n` to `m_axis_tvalid`, must take longer than that
spread less both minimum port delays to meet hold at BC. The sign-off reports the worst of these
paths apart from the rest. Their margin moves with the placement, and two other placement draws
(`make layout PNR_SEED=N`, then `make signoff`) gave these figures.

| Placement draw | Worst hold slack at BC, input to output ports | Worst hold slack at BC | Sign-off |
|---|---|---|---|
| 2 | +105.5 ps (`rst_n` to `m_axis_tvalid`) | +10.3 ps | passes |
| 3 | +46.5 ps (`pwrite` to `pslverr`) | +18.0 ps | passes |

## Skew calibrator

The skew calibrator is the first companion block. It sits after Ostrich-CAL, or after any source of
16 time-ordered samples a clock, and corrects each sample for the time skew, bandwidth and gain of
the sub-ADC that took it with a per-slot fractional-delay filter in Farrow form. In the background it
measures its own output over blocks of words, estimates what is left of each mismatch, and commits a
new parameter set at one word for all slots. It is usable alone and shares only the divider with
Ostrich-CAL. The ports and registers are specified in *Ostrich-CAL skew calibrator interface
reference* and the arithmetic in *Ostrich-CAL skew calibrator numerics*, both in `doc/`, and its
register header is `sw/ost_skew_regs.h`.

```
                 +-------------------------------------------+
 s_axis_tdata -->| ost_skew_fir                               |--> m_axis_tdata
 s_axis_tuser -->|  word history, constant D and E filters,   |--> m_axis_tuser
 s_axis_tvalid ->|  gain, delay and bandwidth multiplies,     |--> m_axis_tvalid
 acq_boundary -->|  gap rule, bypass, commit word selection   |
                 +-----+-------------------------------^------+
                       | output word, D and E terms    | live set, armed commit
                       v                               |
                 +-------------+ block    +------------+--+   +---------------+
                 | ost_skew_   |--------->| ost_skew_     |-->| ost_skew_     |
                 | stats       | sums     | update        |new| params        |
                 | lag, sum and|          | checks, law,  |set| live, pending,|
                 | sensitivity |          | divider,      |   | previous,     |
                 | sums, cuts  |          | schedule      |   | commits       |
                 +-------------+          +---------------+   +-------^-------+
                                                                      |
                                   APB4, irq <---> ost_skew_regs -----+
```

### Features

- 16 samples a clock corrected by y = x + g x + d D(x) + b E(x), with a 17-tap antisymmetric
  differentiator D and a 17-tap filter E for the delay-free part of a one-pole bandwidth error at
  12 GHz, generated by `scripts/skew_filters`, in a fixed latency of 12 cycles for every slot, in
  every mode and across commits. Delay range +/-1/8 Ts with a resolution of 2^-18 Ts, gain +/-1/32,
  bandwidth +/-1/4.
- Gaps in `s_axis_tvalid`: windows that cross a gap get the gain term alone, and no statistic
  crosses a gap. Bypass at the same latency. `tuser` passed through, with this block's marker and
  16-bit generation above it.
- Hitless commits of live, pending and previous sets at one word, immediately or at the next
  acquisition-boundary pulse with a timeout, revert, cancel, and a host load of the pending set while
  adaptation is stopped.
- Background estimation on blocks of 2^12 to 2^24 words: lag products, slot and parity-signed sums,
  sensitivity products with the D and E outputs, clip counts; checks in the order DISCARDED,
  CLIPPING, LOW_ACTIVITY, LOCKED and NARROWBAND; an update law that integrates the spacing errors
  along the slots, normalizes by the slots' own powers and solves the bandwidth per slot pattern
  through a regularized inverse, so that it adapts on band-limited noise as well as on tones;
  acquisition and tracking loop gains for gain and delay, a loop gain of its own for the bandwidth,
  mean removal, clamps and CONVERGED.
- The update program is assembled from `rtl/skew/ost_skew_update.prog` by `scripts/skew_program`
  into a generated constant table, whose labels and shared registers follow from the listing.
- APB4 registers with windows onto the three sets and the last block's statistics, readable while
  samples stream, and a level interrupt.
- Parameterized by slots and filter half-length. The small configuration (4 slots, 5 taps) is
  linted and runs top-level tests.

### Measured results

The skew calibrator adapts on band-limited noise as well as on the multitone, and its closure flow
(coverage, formal proofs, layout, equivalence, the gate-level run and the reset check) runs and
passes. It is not yet named a release, because its equivalence proof is blind where two array reads
of the RTL can index past an array's end (Known issues). Each figure names the make target that
measured it.

| Requirement | Measured | Target |
|---|---|---|
| Every output word equal to the model under random parameters from the host and the update, 200 random commits at both policies with timeouts, reverts and cancels, APB traffic, gaps of one and many words and resets; latency at most 12 cycles and the same for every slot, bypass included | Every word and every register read equal to the model, latency 12 on every slot before and after each commit: 201 commits (112 from the update) with 64,800 reads checked on seed 1, likewise on seed 2 and at 4 slots | `make test` (commits_200) |
| Convergence from the identity at the default settings on the acceptance plant, 2^26 words, then every spur at k fs/16 +/- fin at or below -60 dBc for sines near -1 dBFS at 0.05, 0.15, 0.25 and 0.35 fs, on the RTL, on the multitone | Acceptance plant seed 1 (skews within +/-1 ps, bandwidths within +/-3% of 12 GHz, gains within +/-0.2%, 0.5 LSB noise), the 32-tone multitone from 0.02 to 0.4 fs at -12 dBFS rms, 963 updates with every output word equal to the model; NumPy FFT of coherent 65,536-sample captures: worst spur -83.1, -83.0, -82.7 and -79.1 dBc at the four sines, against -60.2, -53.4, -49.2 and -46.5 dBc with correction off | `make skew-acceptance` |
| The same on band-limited noise | Band-limited Gaussian noise from 0.02 to 0.4 fs at -12 dBFS rms, same plant, 963 updates, every output word equal to the model: worst spur -76.4, -76.2, -73.8 and -68.3 dBc at the four sines | `make skew-acceptance SKEW_INPUT=noise` |
| The same, shortened in `make test` | Multitone, 2^21 words of 2^12-word blocks: -75.3, -79.6, -76.9 and -70.4 dBc. Noise, 2^24 words of 2^16-word blocks (noise carries a fixed amount of information a word, so its run cannot be shortened as far): -68.2, -67.8, -69.0 and -65.4 dBc | `make test` (convergence, convergence.noise) |
| Margin over 100 random plants at 2^26 words on the model, worst and median of the largest spur | Multitone: worst -67.7 dBc, median -74.9 dBc. Noise: worst -63.1 dBc, median -69.1 dBc. Correction off: worst -40.6 dBc, median -45.7 dBc. On each input all 96,300 blocks were used and no parameter was clamped | `make skew-margin`, `make skew-margin SKEW_INPUT=noise` |
| Holds leave the live set unchanged bit for bit with their own code | DISCARDED for a block cut by a gap, rst_n, a restart and a commit, and for a held block whose result cycle meets a host COMMIT or REVERT; CLIPPING for an overdriven sine in the INL engine's format and for a constant input on each rail; LOW_ACTIVITY for a small amplitude and DC; LOCKED for tones at fs/16, fs/8 and fs/2 alone and under the signal, and for the exact pair 0.1 + 0.4 fs at four phase sums; NARROWBAND with a ramped live delay set unchanged for single tones at 0.43 and 0.451 fs, whose lag-1 mean lies below -7/8 | `make test` (hold_discarded, hold_commit_meet, hold_clipping, hold_low_activity, hold_locked, hold_locked_pair, hold_high_band) |
| NARROWBAND after convergence, delay still accurate, spurs still at or below -60 dBc | A 0.05 fs sine and two equal tones near 0.1 and 0.4 fs: every block NARROWBAND, gain and bandwidth unchanged, largest delay drift 6 LSB (0.0025 ps), worst spur afterwards -68.9 dBc | `make test` (hold_narrowband) |
| Review cases | Bandwidth mismatch alone (S1), with the bandwidth on the acquisition gain: worst spur -79.1 dBc from -42.2 dBc off, alternating bandwidth pattern 3,953 LSB for 3,932; clamps at each limit (S6); the others as above and in *Design review* | `make test` (bandwidth_mismatch, clamp_limits) |
| Numerics study: convergence for every slot pattern, convergence or a hold on the other inputs, no input worse than with correction off or at a clamp, fewer than 1 block in 100 held as LOCKED on unlocked broadband input | 78 of 78 cases pass, band-limited noise from 0.02 to 0.4, 0.02 to 0.2, 0.2 to 0.45 and 0.05 to 0.45 fs and under a tone 20 dB above it included, each from the identity and after convergence, with no block held as LOCKED (three cases lost to a full disk were rerun on their own) | `make skew-study` |
| A whole block of the longest length, at full scale, read back equal to the model | One 2^24-word block, every lag-0 sum past 2^44, every statistic, the result and the three sets read back bit for bit equal to the model, in 108 s | `make skew-longest` |
| The INL engine feeding the skew calibrator, every word equal to the two models chained, `tuser` passed through | 52,348 words equal, two INL commits and five skew commits | `make test` (skew-test-chain) |
| 575 MHz at the ASAP7 slow corner | 250,530 cells, 50,588 of them registers, area 37,754 um2; met with 15 ps to spare beyond the 50 ps uncertainty by the estimate of layout that synthesis makes (Known issues) | `make synth-skew` |
| Layout with every net routed, no router violation, no negative slack at WC and BC | Laid out whole at full size: 310,083 of 310,083 signal nets routed, 0 router violations, setup +87.3 ps at WC and +392.9 ps at BC, hold +36.1 ps and +18.1 ps, 273,189 cells, 39,769 um2, die 291.7 um square. Paths from input to output ports: setup +170.2 ps at WC (`rst_n` to `pslverr`), hold +105.8 ps at BC (`rst_n` to `irq`) | `make pnr-skew` |
| Netlists equal to the RTL, a top-level test on the netlist, control outputs known after reset | Synthesized and routed netlists proven equivalent (with the reference's unknown values free, Known issues); identity passes on the synthesized netlist from unknown register values; control outputs low in the fourth reset cycle and known for 16 idle cycles after it | `make pnr-skew` |
| Line and branch coverage of at least 90%, the test plan's cover points | 99.1% of lines (1,689 of 1,704), 98.6% of branches (290 of 294), 22 of 22 cover points, 14 exclusions with reasons | `make coverage` (coverage-skew) |
| Formal proofs at a small size | 13 SymbiYosys tasks at 4 slots and 5 taps, all unbounded: one set a word with the marker at the switch, a selected commit completes once, the boundary timeout and fence, no used block or update overlapping a commit, the update at its fixed latency, block word counts, operand ranges, each accumulator exact and without overflow at 2^24 words, one APB wait state | `make formal` (formal-skew) |
| 30 mutants drawn across the units | 29 killed, 1 waived (row 19, whose quotient the residual test keeps from every output) | `make mutants` |

The skew calibrator is laid out whole, at full size, from `syn/skew/config.mk` and
`syn/ost_skew_top.sdc`, although it exceeds 40,000 cells. It has no macros, and the die is square and
sized for 45% utilization. Its ports have the same minimum and maximum delays on a virtual clock as
the INL engine's, `rst_n` included, and there are no timing exceptions. Its clock tree's skew has the
same 150 ps bound.

### Known issues of the skew calibrator

| Item | Reason |
|---|---|
| The bandwidth converges slowly | The bandwidth of each slot pattern now moves at `MU_BW` / 256 times abs(F)^2 / (abs(F)^2 + lambda^2) a block, a time constant of about 220 blocks for the strongest pattern of broadband input and over 2,000 for the weakest, because on noise-like input nothing faster is supported by the statistics. On the multitone this costs some 3 to 8 dB against the earlier law (worst of 100 plants -67.7 dBc), and after 2^23 words a bandwidth pattern of the study had reached only -59.4 dBc. `STATUS.CONVERGED` reports the gain and the delay only. |
| Spurs on noise are closer to the limit | After 2^26 words on band-limited noise the worst of 100 plants is -63.1 dBc, 3.1 dB inside the limit, and the bandwidth residual stays near 1.2% rms, because a block of noise tells little about the weakly observed patterns. |
| Synthesis margin below 30 ps | The synthesis estimate moves between 15 and 40 ps on the same filter paths from build to build, as synthesis trades spare time for area. Splitting the deepest D-filter add over another level was tried and left the block at 7 ps, and more stages in the update engine did not move its figure, so both were dropped. The layout meets setup at WC with more room (results above). |
| The equivalence check lets an unknown reference value take any value | The statistics' operand pick and one read of the update engine's arrays can index past an array's end in the RTL, where the reference holds x. The proof is therefore blind where the RTL holds x, and those indices should be bounded in the RTL. |
| Weak second-order locked content biases the estimate | Two unlocked tones whose sum or difference is a multiple of fs/16 look like a fixed mismatch. Strong ones are held as LOCKED by the residual test; a second tone 20 dB down passes and biases the result (*Ostrich-CAL skew calibrator interface reference*, Limits of blind estimation). |
| The figures were taken on nearly but not exactly the same tree | The acceptance, margin and study ran before a held block's result cycle meeting a host command was made to record DISCARDED, a change that no run without host commands sees. The acceptance also ran before the RTL held the delay on a lag-1 mean below -7/8. The model held it throughout and the RTL matched the model word for word, so that hold did not act in those runs. The layout, coverage and `make test` ran after both changes. |

## Building and testing

The continuous-integration run is `.ci/run`, which installs what it needs and calls

```
make lint elab test coverage formal mutants
```

each run even when an earlier one fails. It starts the build of the coverage benches in the
background first, so that the long Verilator compile runs beside lint, elab, test, formal and
mutants, and each step prints its wall clock and CPU time. The figures below were taken at four jobs
on a shared eight-core machine (load average 17 to 26), one step at a time, before the skew
calibrator's coverage and proofs joined the run. The skew calibrator's coverage adds about 6 minutes
of wall clock and 20 of CPU time at four jobs, and its proofs about 2 minutes.

| Step | Wall clock | CPU time |
|---|---|---|
| Coverage build, beside the steps below | 35 min | 28 min |
| `make lint` | 41 s | under 1 min |
| `make elab` | 2 s | under 1 min |
| `make test` | 24 min | 32 min |
| `make formal` (two jobs) | 11 min | 9 min |
| `make mutants` | 3.5 min | 12 min |
| `make coverage` of the INL engine (54 runs, spurs the longest at 22 min) | 48 min | 139 min |

The whole run with both blocks, on a fresh clone with an empty HOME and eight otherwise idle cores,
passed in 29 minutes of wall clock: test 4 minutes (161 passed), formal 5, mutants 2, and coverage
18 minutes of runs after an 11-minute build that ran beside the other steps. It takes about 207 CPU
minutes, so on two cores it needs at least 104 minutes of wall clock (Known issues).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the production build and on the small configuration (`LANES=4`, `CODE_W=6`) of both blocks (the skew calibrator's small one is `SLOTS=4`, `HALF_TAPS=2`) |
| `make elab` | Synthesis reads each whole block and refuses latches, combinational loops and undriven or multiply driven nets, with the macros as black boxes from their Liberty views (`elab-ost`, `elab-skew`) |
| `make test` | Unit benches (`dv/unit/`, `dv/skew/unit/`) and top-level tests (`dv/tests/list.txt`, `dv/skew/tests/list.txt`, some also at the small size, and the chained test) in parallel, on fixed seeds, from a random start state, with assertions on; ends with "N passed, M failed". Records and blocks are shortened, and each test says by how much. `TEST_BLOCKS=ost` or `skew` runs one block's tests |
| `make one TEST=name` | One test, by the name that `make test` reports (`unit-hist`, `identity.2`, `skew-test-identity`) |
| `make coverage` | Line and branch coverage of the RTL in Verilator over the top-level tests and unit benches, with the exclusions and cover points of each block (`coverage-ost` with `dv/coverage/`, `coverage-skew` with `dv/skew/coverage/`); fails if either block fails |
| `make formal` | SymbiYosys proofs of the INL engine at 4 lanes, 5 tables and 6-bit codes, then of the skew calibrator at 4 slots and 5 taps (`formal-skew`) |
| `make mutants` | Runs the deliberate faults of `dv/mutants/mutants.tsv` and `dv/skew/mutants/mutants.tsv`, each in a copy of the tree, against the tests named in its row; row 18 of the first is proven equivalent and row 19 of the second waived (`mutants-ost`, `mutants-skew`) |
| `make model-selftest` | The model's hand-computed cases |
| `make synth` | Full-size synthesis for ASAP7 at the slow corner and 575 MHz; reports in `build/synth/` |
| `make reset-check` | After `make synth`: netlist register bits still unknown after four clocks of reset, then the control outputs (`m_axis_tvalid`, `pready`, `pslverr`, `cal_req`, `irq`) in a simulation of the netlist from unknown values |
| `make pnr` | Release sign-off, outside the CI run: `synth`, `layout`, `signoff`, `equivalence`, `gate-sim` and `reset-check` in turn, each run even if an earlier one fails; fails if any fails (10 to 15 minutes) |
| `make layout` | Place and route of the synthesized netlist under OpenROAD-flow-scripts, to GDS; results and reports in `build/pnr/` |
| `make signoff` | After `make layout`: fails unless every net is routed, the router reports no violation, and setup and hold slack are not negative at WC and BC, both over the whole block and on the paths from input to output ports, which it reports apart |
| `make equivalence` | After `make layout`: proves the synthesized and the routed netlist equal to the RTL |
| `make gate-sim` | After `make synth`: the top-level test identity on the netlist, from unknown register values |
| `make absolute-acceptance` | The absolute acceptance on 16 sub-ADCs at 2^24 words, one simulation a sub-ADC, then the NumPy levels and residual INL (about half an hour) |
| `make absolute-acceptance-gated` | The same with each record cut into cal_ack windows of 2,000 to 6,000 cycles and user signal between them; `ABSOLUTE_GOLDEN_MULTIPLE` picks the calibration sine (about 25 minutes with six simulations at a time) |
| `make spurs-acceptance` | One relative round on the RTL at 2^20-word records with sine captures before and after it, then the spur measurement (about 4 minutes and 2.6 GB); `SPUR_INPUT=uniform`, `SPUR_SEED` and `SPUR_RECORD_LOG2` change the run |
| `make spurs-margin` | The same round on the model alone at the default 2^32-word record, over 100 random plants under random broadband input (about a minute) |
| `make synth-skew` | Full-size synthesis of the skew calibrator for ASAP7 at the slow corner and 575 MHz; reports in `build/synth-skew/` |
| `make pnr-skew` | The skew calibrator's sign-off, outside the CI run: `synth-skew`, `layout-skew`, `signoff-skew`, `equivalence-skew`, `gate-sim-skew` and `reset-check-skew` in turn, as `make pnr` does; about 20 minutes on three cores, and about 8 GB for the equivalence |
| `make program` | Assembles the skew calibrator's update program from `rtl/skew/ost_skew_update.prog` into `rtl/skew/ost_skew_update_program.sv`; lint fails on a stale table |
| `make skew-acceptance` | The skew calibrator's convergence acceptance on the RTL: 2^26 words on the acceptance plant, then the sine captures and the spur measurement (about 30 minutes); `SKEW_INPUT=noise` runs it on band-limited noise |
| `make skew-longest` | One whole 2^24-word block at full scale on the RTL, with the statistics, result and sets read back against the model (about 2 minutes) |
| `make skew-study` | The closed-loop cases of the skew calibrator's numerics on the model (about an hour at `SKEW_JOBS=3`) |
| `make skew-margin` | Random acceptance plants on the model at 2^26 words each (`SKEW_PLANTS`, 100 by default; `SKEW_INPUT=noise` for band-limited noise; about 1.5 hours for both inputs at eight jobs) |
| `make skew-plant-check` | The plant's band-limited noise against its request |
| `make skew-vtest-NAME` | One skew calibrator top-level test built in Verilator |

Tests listed in `dv/tests/known_failures.txt` or `dv/skew/tests/known_failures.txt` still run and are
reported, but do not fail the run.
Tool versions, and which tool runs each step, are given in `tools/README.rst`.

## Known issues

| Item | Reason |
|---|---|
| The RTL spur run uses a deterministic comb input at 2^20-word records | Random broadband input needs records near the default, because the reference takes one of the 16 samples of each word and its histogram carries about 2 LSB of sampling noise at 2^20 words. The same round on the RTL under random broadband input falls -1.1 dB (`make spurs-acceptance SPUR_INPUT=uniform`), as the model predicts at that record. The simulator reaches 2^25-word records in 2 hours, and the model's word history limits the run to 2^20 words. The figure under random broadband input at the default record comes from the bit-exact model (`make spurs-margin`). |
| A record takes 7.5 s a sub-ADC at the default length | 2^32 words is the default because 2^30 left one random plant in 1,000 at 19.96 dB. Shorter records can be programmed and lose spur reduction as the table above shows. |
| A gated absolute record needs a sine that steps at least 0.1 cycle a word | With each record cut into about 4,200 cal_ack windows, the seed's own sine (0.977 cycles a word, so 0.023 cycles a sample as a sub-ADC sees it) leaves 0.407 LSB of residual INL on the worst of 16 sub-ADCs, 3 of them over 0.25 LSB (`make absolute-acceptance-gated`). Each window ends part of the way through a cycle of the sine as the sub-ADC sees it, and these part cycles add up in the cumulative histogram as a random walk whose steps grow as the sine slows. The interface reference therefore asks a gated record for a sine that steps between 0.1 and 0.9 cycles a word and windows of at least 2,000 words, and the figure at 0.102 cycles a word (0.244 LSB) has little margin. *Ostrich-CAL verification*, section *Gated record*, gives the figures. |
| A front end that breaks the 16-cycle cal_ack rule is not detected | abs_latency shows that 24 cycles of undelayed latency let 8 user words into each window and move the table by up to 2.1 LSB, and the calibration is still accepted. |
| The design review's offset case is checked on the RTL only on average | abs_review_offset runs it on the RTL at 2^20 words. Sub-ADCs 0 and 1 agree within 0.042 LSB at equal inputs, and the relative round moves sub-ADC 0 by -0.026 LSB on average, but single entries differ by up to 1.6 LSB, because the reference histograms of both records sample a random sub-ADC each word. The 0.25 LSB limit on every entry is checked on exact histograms in the model (abs_curve). |
| Formal proofs leave parts out | The solver and build, solver reads of the histograms, slot order and overrange handling on the output path, and production sizes are not in the proofs. The guard window, the taps and the reference LFSR are proven with the slot order at reset, and the bound on a histogram window read that meets a clear at 4-bit codes only. The histogram sum is proven directly at 4-bit codes and through the per-bin count at 6-bit codes. *Ostrich-CAL verification*, section *Formal*, lists what each proof covers. |
| The continuous-integration run barely fits two cores | It takes about 207 CPU minutes with both blocks, most of it in the INL engine's coverage runs, whose testbench spends most of each cycle on nonblocking assignments in an APB task that Verilator inlines several thousand times. On eight cores it took 29 minutes; on two it needs at least 104 minutes, close to the two-hour limit. |
