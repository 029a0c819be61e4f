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

To be completed as the units pass their tests at the top level.

## Measured results

Each figure names the make target that measured it. Synthesis figures are for the slow corner (RVT
SS libraries) at 575 MHz, by the estimate of layout that synthesis makes.

| Figure | Value | Target |
|---|---|---|
| Cells, of which registers | 47,440, of which 9,635 | `make synth` |
| Area | 129,392 um2, of which 114,031 um2 in 34 `fakeram7_2048x39` and 8,806 um2 in 32 `fakeregfile_128x64` | `make synth` |
| Setup slack at 1,739 ps | met (0 ps to spare, since synthesis trades spare time for area) | `make synth` |
| Register bits still unknown after four clocks of reset | 7,109 bits in 122 registers | `make reset-check` |
| Test runs | 30 (5 unit benches, 25 top-level runs), 24 passing | `make test` |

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

- The two common-curve memories of ost_build are removed by synthesis, because the curve pass that
  writes them is not built yet. The area above lacks them.
- The failing test runs are listed, each with its reason, in `dv/tests/known_failures.txt`.
- The mutant table has not been drawn yet, so `make mutants` fails.
