# Hirta-PMC

Hirta-PMC is the droop-response and power-capping controller of a 32-core server
die (8 clusters of 4 cores, 4 rails, 8 partitions). It is hand-written
SystemVerilog for one 450 MHz clock on ASAP7. A fast path answers sensor droops
within two cycles, and an interval path runs estimation, calibration, limits,
allocation and ramp limiting once per control interval. Firmware only sets
policy through an APB4 register port. The ports and registers are specified in
`doc/interface.rst`.

```
                 +-----------------------------------------------------------+
  APB4 --------->| hrt_config (shadow / active / window sets, commit check)  |
                 |     |  cfg, win                                           |
                 |     v                                                     |
                 | hrt_sequencer --- seq (t0, start[E..R], abort) ---+       |
                 |                                                   |       |
  sensor codes ->| hrt_droop_agent x32 --stretch------------------------------> stretch
                 |        | throttle, fault                          |       |
  emergency ---->| hrt_sync --+                                      |       |
                 |        v   v                                      v       |
                 |      hrt_actuator (levels, grants, P-state) <----------------> throttle,
                 |        ^           ^                                      |   P-state
  events ------->| hrt_activity_estimator (E) -> hrt_calibration (C)         |
  regulators --->| hrt_limit_controller (L) -> hrt_allocator (A)             |
  thermal bus -->| hrt_thermal_limiter (beside E)                            |
                 |      hrt_ramp_limiter (R): caps, grants, droop blame      |
                 |      hrt_monitor: event log, counters, interrupts  -----------> irq
                 +-----------------------------------------------------------+
```

## Running the checks

Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible and SymbiYosys
must be on the path, and `FLOW_HOME` must point at the OpenROAD flow (the lint
of the macro build reads the ASAP7 RAM blackbox from there). Everything is built
under `build/`.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `elab` and `test`, as CI runs them through `.ci/run` |
| `make lint` | Verilator `-Wall` and slang on `rtl/hrt_pmc.f`, with and without `HRT_ASAP7_MACROS` |
| `make elab` | Yosys reads the design and fails on any latch, logic loop, undriven or multiply driven net |
| `make test` | every unit bench under `dv/unit/` and every top-level test, ending with `N passed, N failed` |
| `make unit-<name>` | one unit bench, for example `make unit-droop_agent` |
| `make top TEST=<name>` | one top-level test on the common binary |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`, each row on a copy of `rtl/` |

`JOBS` sets the parallel runs and Verilator threads (4 by default) and `SEED`
the seed of every run (1 by default). Tests start from random register
contents (`+verilator+rand+reset+2`) with assertions enabled. A test listed in
`dv/known_failures.txt` still runs and is reported, but does not fail
`make test`.

## Directed top-level tests

| Test | What it checks |
|---|---|
| `dir_reset_values` | Fail-safe outputs and a silent port in reset, every register's reset value, no level below 15 before the first grants, the 255-cycle reset hold of stretch |
| `dir_reg_rw` | Every shadow register with all ones, zeros, random data and byte strobes, wait states, ignored `paddr[1:0]` |
| `dir_pslverr` | Unmapped, read-only, pending-commit and locked writes, the write-only `COMMIT`, lock bits set-only and cleared by reset |
| `dir_commit` | Boundaries and `INTERVAL_COUNT` to the cycle, commit check timing, a boundary inside the check, every rejection code and their order, values at their limits |
| `dir_stretch_latency` | Stretch in t+2 and siblings in t+3, hold and hysteresis, threshold changes at a boundary with codes placed cycle by cycle around it |
| `dir_emergency_windows` | An emergency pulse in every stage window and around the boundary, every core at the emergency level within 6 cycles, releases only through grants, issue-rate invariant |
| `dir_watchdog` | Every watchdog limit at its worst case under a power virus, stage cycles within their figures, sequences that keep granting |
| `dir_reset_mid_traffic` | Reset during APB traffic and a held droop, an APB write and a droop in the first cycle after release |
| `dir_irq_log` | Interrupt enable and W1C status, `irq_o`, a set and a clear in the same cycle |

## Results

| Result | Measured by | Value |
|---|---|---|
| Verilator `-Wall` and slang, default and macro builds | `make lint` | no warnings, three waivers in `rtl/lint/verilator.vlt` |
| Latches, logic loops, undriven and multiply driven nets | `make elab` | none, three frontend warnings about unreset block-local variables |
| Unit benches | `make test` | 122 passed, 3 failed, all in the configuration bench (`reset_mid_traffic`) |
| Directed top-level tests | `make top TEST=<name>` | 5 of 8 passed with the RTL assertions that fire at time zero ignored, see below |

The directed results come from a top-level binary that was built before the
last round of test changes. `dir_commit` (cycle timing part), `dir_irq_log`
and the lane-0 checks of `dir_pslverr` have not run yet.

## Known issues

- The top-level binary does not build at present. One test process of the
  testbench inlines every closed-loop test into a single coroutine of about
  900,000 lines of C++, and the compiler runs out of memory on it.
- Every top-level test stops at the first clock edge on RTL assertions, because
  the internal reset is unknown until the first edge: `rst_ni` starts low with
  no falling edge, so the synchronizer is only cleared at that edge.
- `dir_watchdog` and `dir_emergency_windows` fail because no core leaves level
  15 under the reset configuration. Core budgets come out below core demand
  with an unbounded package budget, so every target level stays at 15.
- `dir_reset_mid_traffic` fails because the stretch of an unstretched core is
  still low at the first edge after `rst_ni` falls.
- The monitor's event log format is not yet specified, so `dir_irq_log` does
  not pop or decode log entries.
- No legal configuration can make the watchdog fire, because every limit is
  held at or above its stage's worst case and the worst cases fit the shortest
  interval. `dir_watchdog` therefore checks that no abort happens at the worst
  case, and the abort path is covered only by the sequencer's unit bench.

## Mutants

`scripts/mutants_draw.py` draws 30 one-line faults once, half in control and
half in datapath lines, and writes them with the test that must catch each to
`dv/mutants/mutants.tsv`. `make mutants` runs `scripts/mutants_run.py`, which
applies every row to a copy of the tree and reports it as killed, survived or
not run. No rows have been drawn yet, so no unit's mutants run in CI.
