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
uncertainty held back for the layout.

| Figure | Value | Target |
|---|---|---|
| Cells, of which registers | 45,726, of which 9,780 | `make synth` |
| Area | 129,349 um2, with 34 `fakeram7_2048x39` and 32 `fakeregfile_128x64` | `make synth` |
| Setup at 1,739 ps | met with 18 ps to spare beyond the 50 ps uncertainty | `make synth` |
| Register bits unknown after four clocks of reset | 7,231 in 117 datapath registers | `make reset-check` |
| Correction latency | 6 cycles on every slot, before and after every commit | `make test` (identity and every top-level test) |
| Reset to first output | word presented in init cycle 2,048 appears in cycle 2,054 | `make test` (identity) |
| Histogram clear | 2,048 cycles | `make test` (clear_timing) |
| Solve and build per sub-ADC, full-scale span | about 10,450 cycles with the host slot, at most 11,455 with random stalls (limit 16,384) | `make unit-solve` |
| One-round spur fall, INL scaled by sin(2 pi i/16), exact histograms | 41.1 dB (a reference after correction gives 14.4 dB) | `make test` (plan_spur) |
| Common-curve drift over 100 relative rounds, 2^24-word records | 0.21 LSB rms (a reference after correction gives 5.7 LSB rms) | `make test` (plan_drift) |
| One-round spur fall on sampled 2^30-word histograms, three random plants with bows and steps up to 3 LSB, 0.5 LSB noise | 21.6 to 25.5 dB | `make test` (plan_record) |
| Mutants (deliberate one-line test bugs) | 29 of 30 caught, 1 waived with its reason | `make mutants` |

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
| `make reset-check` | After `make synth`: netlist register bits still unknown after four clocks of reset |
| `make mutants` | Runs the deliberate faults of `dv/mutants/mutants.tsv`, each in a copy of the tree, against the test named in its row |

Tests listed in `dv/tests/known_failures.txt` still run and are reported, but do not fail the run.
Tool versions, and which tool runs each step, are given in `tools/README.rst`.

## Known issues

| Item | Reason |
|---|---|
| Absolute mode is not built | The sine code-density solve, the cal_req/cal_ack handshake with its guard window and timeouts, and the curve pass are missing. `CTRL.MODE` = 1 is refused and `cal_req` stays low. |
| The common curve is never written | Only the curve pass of absolute mode writes it, so relative mode always uses the identity curve and synthesis removes the two curve memories. |
| The 20 dB spur figure of the requirements is not measured on the RTL | It needs records of 2^30 words a sub-ADC (16 lanes, over 10^10 cycles), beyond the simulator. The arithmetic is measured on sampled and exact histograms (plan_record, plan_spur) and the RTL is held to it bit for bit on short records. The margin is small: 21.6 dB on the worst of three random plants at 2^30 words, and 2^28 words fall short. |
| The 200-commit acceptance run has no cal_ack delays | commits_200 makes over 200 commits a seed, but cal_ack delays need absolute mode. |
| Formal proofs, line and branch coverage, layout and equivalence | Not yet part of the flow. Timing is the synthesis estimate only. |
| One mutant waived | Row 18 changes a reset value that is never observed (argued by reading, not proved). |
