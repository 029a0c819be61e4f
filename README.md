# Ostrich-CAL

Ostrich-CAL is a background INL calibration engine for one channel of a 16-way time-interleaved
12-bit ADC at 575 MHz. Every sample is corrected through its sub-ADC's table, while one sub-ADC at a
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
                |  divider    |         |  checks     |  clamp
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
- Relative background calibration: target and reference histograms of raw codes (reference lane
  from a 16-bit LFSR), a statistics pass with the clipping, amplitude, lane-distribution, missing-code
  and low-bin checks, two-pointer matching with an exact pipelined divider, carried-over entries
  shifted at both seams, monotonic clamp and the INL check, built into the spare and committed.
  Rounds over a lane mask, single or continuous.
- Histograms of 4,096 32-bit bins in lockstep read-modify-write pipelines with forwarding and
  saturation, 33-bit accepted, eligible and overrange counts.
- APB4 registers, table and histogram windows readable while samples stream, factory load into the
  spare, commands with status codes, level interrupt, and a C register header (`sw/ost_regs.h`).

## Measured results

Each figure names the make target that measured it. Synthesis figures are for the ASAP7 slow corner
(RVT SS libraries) at 575 MHz, by the estimate of layout that synthesis makes, with 50 ps of setup
uncertainty held back for the layout. Layout figures are for the whole block after routing and
extraction, at the WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C) corners, with the same 50 ps.

| Figure | Value | Target |
|---|---|---|
| Cells, of which registers | 70,211, of which 15,612 | `make synth` |
| Area | 139,560 um2, with 36 `fakeram7_2048x39` and 32 `fakeregfile_128x64` | `make synth` |
| Setup at 1,739 ps | met with 3 ps to spare beyond the 50 ps uncertainty | `make synth` |
| Cells after layout (fill and tap cells left out) | 83,581, area 142,351 um2, die 595.6 um square | `make layout` |
| Setup slack, WC and BC | +70.7 ps and +361.7 ps, no negative slack | `make layout` |
| Hold slack, WC and BC | +34.3 ps and +8.8 ps, no negative slack | `make layout` |
| Router violations, routed nets | 0, and 89,284 of 89,284 signal nets routed | `make layout` |
| Netlist against RTL | equivalent, synthesized and routed, every macro compared at its pins | `make eqcheck` |
| Top-level test on the synthesized netlist, from unknown register values | identity passes | `make gate-sim` |
| Register bits unknown after four clocks of reset | 12,710 in 173 registers (among them `u_regs.primed_q`, `kind_q` and `error_q`, which take the APB inputs in the last reset cycle) | `make reset-check` |
| Control outputs in and after reset, from unknown values | low in the fourth reset cycle, known in the 16 idle cycles after it | `make reset-check` |
| Correction latency | 6 cycles on every slot, before and after every commit | `make test` (identity and every top-level test) |
| 200 random commits under full traffic, with APB writes, cal_ack delays, absolute calibrations and resets | every output word equal to the model's lookup in the table of record, latency 6 on every word before and after each commit, on seeds 1, 2 and 3 | `make test` (commits_200) |
| Reset to first output | word presented in init cycle 2,048 appears in cycle 2,054 | `make test` (identity) |
| Histogram clear | 2,048 cycles | `make test` (clear_timing) |
| Solve and build per sub-ADC, full-scale span | about 10,450 cycles with the host slot, at most 11,455 with random stalls (limit 16,384) | `make unit-solve` |
| One-round spur fall, INL scaled by sin(2 pi i/16), exact histograms | 41.1 dB (a reference after correction gives 14.4 dB) | `make test` (plan_spur) |
| Common-curve drift over 100 relative rounds, 2^24-word records | 0.21 LSB rms (a reference after correction gives 5.7 LSB rms) | `make test` (plan_drift) |
| One-round spur fall on sampled 2^30-word histograms, three random plants with bows and steps up to 3 LSB, 0.5 LSB noise | 21.6 to 25.5 dB | `make test` (plan_record) |
| One-round spur fall on the RTL, 16 sub-ADCs with bows and steps up to 3 LSB, 0.5 LSB noise, 2^20-word records of a deterministic comb input (see Known issues), coherent 65,536-sample captures | largest spur 32.6 dB, summed spur power 35.5 dB (seed 1); worst of seeds 1 to 5 30.3 and 31.7 dB | `make spurs-acceptance` (`SPUR_SEED=1` to `5`) |
| The same RTL round under random broadband input | largest spur -1.1 dB, summed spur power 1.4 dB (fails, as the model predicts at this record) | `make spurs-acceptance SPUR_INPUT=uniform` |
| One-round spur fall at the default 2^30-word record under random broadband input, bit-exact model on histograms drawn from the plant's code probabilities, 100 random plants | largest spur worst 21.4 dB, median 27.7 dB; summed spur power worst 22.2 dB, median 28.1 dB. Over 1,000 plants one falls to 19.96 dB (largest spur) and the 1st percentile is 22.1 dB | `make spurs-margin` (`SPUR_MARGIN_PLANTS=1000`) |
| The same at shorter and longer records, worst and median of the largest spur over 20 plants | 2^26: 14.7 and 17.8 dB, 2^28: 18.3 and 23.4 dB, 2^31: 25.0 and 30.3 dB, 2^32: 26.6 and 31.1 dB | `make spurs-margin SPUR_MARGIN_RECORD_LOG2=L` |
| Mutants (deliberate one-line test bugs) | 29 of 30 caught, 1 waived with its reason | `make mutants` |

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

## Building and testing

The continuous-integration run is `.ci/run`, which calls

```
make lint test elab
make mutants MUTANT_UNITS="units whose tests pass"
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the production build and on the small configuration (`LANES=4`, `CODE_W=6`) |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops and undriven or multiply driven nets, with the macros as black boxes from their Liberty views |
| `make test` | Unit benches (`dv/unit/`) and top-level tests (`dv/tests/list.txt`) in parallel, on fixed seeds, from a random start state, with assertions on; ends with "N passed, M failed" |
| `make one TEST=name` | One test, by the name that `make test` reports (`unit-hist`, `identity.2`) |
| `make synth` | Full-size synthesis for ASAP7 at the slow corner and 575 MHz; reports in `build/synth/` |
| `make reset-check` | After `make synth`: netlist register bits still unknown after four clocks of reset, then the control outputs (`m_axis_tvalid`, `pready`, `pslverr`, `cal_req`, `irq`) in a simulation of the netlist from unknown values |
| `make pnr` | Release sign-off, outside the CI run: `synth`, `layout`, `signoff`, `eqcheck`, `gate-sim` and `reset-check` in turn, each run even if an earlier one fails; fails if any fails |
| `make layout` | Place and route of the synthesized netlist under OpenROAD-flow-scripts, to GDS; results and reports in `build/pnr/` |
| `make signoff` | After `make layout`: fails unless every net is routed, the router reports no violation, and setup and hold slack are not negative at WC and BC |
| `make eqcheck` | After `make layout`: proves the synthesized and the routed netlist equal to the RTL |
| `make gate-sim` | After `make synth`: the top-level test identity on the netlist, from unknown register values |
| `make spurs-acceptance` | One relative round on the RTL at 2^20-word records with sine captures before and after it, then the spur measurement (about 4 minutes and 2.6 GB); `SPUR_INPUT=uniform`, `SPUR_SEED` and `SPUR_RECORD_LOG2` change the run |
| `make spurs-margin` | The same round on the model alone at the default 2^30-word record, over 100 random plants under random broadband input (about a minute) |
| `make mutants` | Runs the deliberate faults of `dv/mutants/mutants.tsv`, each in a copy of the tree, against the test named in its row |

Tests listed in `dv/tests/known_failures.txt` still run and are reported, but do not fail the run.
Tool versions, and which tool runs each step, are given in `tools/README.rst`.

## Known issues

| Item | Reason |
|---|---|
| Absolute mode is not built | The sine code-density solve, the cal_req/cal_ack handshake with its guard window and timeouts, and the curve pass are missing. `CTRL.MODE` = 1 is refused and `cal_req` stays low. |
| The common curve is never written | Only the curve pass of absolute mode writes it, so relative mode always uses the identity curve. Synthesis keeps the two curve memories, unread, so that the layout holds every macro. |
| The 20 dB spur figure of the requirements is not measured on the RTL | It needs records of 2^30 words a sub-ADC (16 lanes, over 10^10 cycles), beyond the simulator. The arithmetic is measured on sampled and exact histograms (plan_record, plan_spur) and the RTL is held to it bit for bit on short records. The margin is small: 21.6 dB on the worst of three random plants at 2^30 words, and 2^28 words fall short. |
| The RTL spur run uses a deterministic comb input at 2^20-word records | Random broadband input needs records near the default 2^30 words, because the reference takes one of the 16 samples of each word by the LFSR and its histogram then carries about 2 LSB of sampling noise at 2^20 words. The simulator reaches 2^25-word records in 2 hours, and the model's word history limits the run to 2^20 words. The figure under random broadband input comes from the model at 2^30 words (`make spurs-margin`). |
| The spur fall under random broadband input at the default record has a thin margin | Over 1,000 random plants at 2^30 words the model gives a worst fall of 19.96 dB for the largest spur (one plant short of 20 dB) and a 1st percentile of 22.1 dB. 2^32-word records give 22.4 and 25.1 dB (`make spurs-margin SPUR_MARGIN_PLANTS=1000 SPUR_MARGIN_RECORD_LOG2=32`). |
| Formal proofs, line and branch coverage | Not yet part of the flow. |
| One mutant waived | Row 18 changes a reset value that is never observed (argued by reading, not proved). |
