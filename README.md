# Hirta-PMC

Hirta-PMC is the droop-response and power-capping controller of a 32-core server
die (8 clusters of 4 cores, 4 rails, 8 isolated partitions). It is hand-written
SystemVerilog for one 450 MHz uncore clock on ASAP7. A fast path answers sensor
droops within two cycles, and an interval path runs estimation, calibration,
limits, allocation, budget-to-level conversion and ramp limiting once per
control interval. Firmware only sets policy through an APB4 register port.

The ports and registers are specified in `doc/interface.rst`, the split into
units in `doc/units.rst`, the test plan in `doc/verification.rst` and the review
of the plan in `doc/design_review.rst`. The C register header is
`sw/include/hrt_regs.h`.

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

## Features

- 32 droop agents: threshold 2 on the registered code sets stretch two cycles
  after the port, siblings one cycle later, hysteresis and a hold of 8 to 255
  cycles, threshold 1 on a 4-sample moving minimum for the droop throttle,
  out-of-range and stuck sensor faults with a safe level.
- Actuator: most-restrictive combine of slow level, droop, fault, trip and
  emergency levels, slow level raised with every source and lowered only by
  staggered grant increments, budget-to-level search in stage X at the core's
  present P-state, guard levels for the guaranteed portions, available-slot
  counting, a P-state policy that steps down under a high target level and
  back up after relief windows, and the handshake with a timeout.
- Activity estimator: 32 x 16 windowed event counters, one MAC pipeline per
  cluster for the standardized linear model, one full-rate stage shared by the
  eight clusters, one bilinear leakage interpolator, full-rate demand capped
  by the non-budget levels.
- Calibration of a gain and an offset per rail against regulator energy with
  bounded steps.
- Limit controller: rail power per sample, PL1 and PL2 averages, dropout
  handling, and package loops that feed the target (PL2 until the long-window
  average reaches PL1, then PL1) forward with a bounded PI trim on
  short-window power, a ceiling of measured power plus a quarter of the target
  and a slew of an eighth per interval, package budget less the reserve. One
  rail guard per rail predicts the regulator current with a second-order model
  driven by the cores' live activity and corrected by every sample, trips on
  the predicted peak, raises flagged cores by excess up to their keep levels
  and escalates past them only with GUARD_BREAK, and runs the rail loop below
  the limit by a margin with a bounded rise.
- Thermal limiter: sensor capture with validity and staleness, hotspot maximum,
  a PI loop per hotspot whose steps go to flagged cores by excess up to their
  keep levels, escalation with GUARD_BREAK, critical limit to the emergency
  path.
- Allocator: weighted max-min shares with floors and caps by bisection,
  scaled minimums, proportional split through per-partition reciprocals from a
  radix-4 divider, per-rail cut above the guaranteed portions, 172 cycles worst
  case.
- Ramp limiter: decreases to target, reclaim, slack charged against the step,
  round-robin grants per partition, a second pass and a trim to the step that
  start from a rotating pointer, the boundary clamp before each boundary,
  droop blame over the rail by power-weighted activity, allowance penalties.
- Configuration: APB4 slave, shadow, active and window sets, a registered
  commit check with rejection codes 1 to 11 (code 11 rejects guaranteed
  minimums that do not fit a rail), lock bits. Sequencer with per-stage
  watchdogs.
- Monitor: timestamped 128-entry event log in RAM, 120 64-bit counters in RAM
  updated once per interval, write-one-to-clear interrupts.

## Running the checks

Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible, SymbiYosys
with bitwuzla and yices, eqy and Python 3 must be on the path, and
`FLOW_HOME` must point at the OpenROAD flow (the lint of the macro build reads
the ASAP7 RAM blackbox from there). Everything is built under `build/`. The
test command is `make ci`, which `.ci/run` calls.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `elab`, `test`, `coverage`, `formal` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on `rtl/hrt_pmc.f`, with and without `HRT_ASAP7_MACROS` |
| `make elab` | Yosys reads the design and fails on any latch, logic loop, undriven or multiply driven net |
| `make test` | every unit bench under `dv/unit/` and every top-level test, ending with `N passed, N failed` |
| `make coverage` | `make test`, then line, branch and cover-point coverage against the targets (`scripts/coverage.py`) |
| `make formal` | the SymbiYosys proofs under `formal/` and their simulation benches |
| `make mutants` | every row of `dv/mutants/mutants.tsv` on a copy of the tree, with the equivalence proofs of the rows that have one |
| `make unit-<name>` | one unit bench, for example `make unit-droop_agent` |
| `make top TEST=<name>` | one top-level test on the common binary |
| `make synth` | synthesis of the full design with the ASAP7 flow and timing at both corners (outside CI) |
| `make synth UNIT=<module>` | the same for one unit, slice or module |
| `make pnr UNIT=<unit>` | one unit or slice through the whole flow to a routed design, checked by `scripts/pnr_report.sh` (outside CI) |
| `make gate-sim` | `dir_gate_smoke` on the netlist of `make synth` in Verilator with the ASAP7 cell models (outside CI) |
| `make gate-reset` | the netlist of `make synth` in Icarus from unknown state through reset, every control output checked (outside CI) |

`JOBS` sets the parallel runs and Verilator threads (4 by default), `SEED`
the seed of every run (1 by default) and `COVERAGE=0` builds the tests
without coverage. Tests start from random register contents
(`+verilator+rand+reset+2`) with assertions enabled. A test listed in
`dv/known_failures.txt` still runs and is reported, but does not fail
`make test`.

## Results

Every figure below was measured by the make target named with it, on seed 1
unless a seed is given. The requirements' targets are given as they stand.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Stretch latency, own and siblings | 2 and 3 cycles | 2 and 3 cycles, also in the commit cycle | `make test` (`dir_stretch_latency`, `unit-droop_agent`) |
| Stretch outputs against the droop agent model | equal every cycle | equal in every top-level test | `make test` (droop scoreboard) |
| Estimate against the floating-point model | 0.25% of full scale | 0.037% of full scale at the top level | `make test` (`closed_main_path`) |
| Share against the weighted max-min model | 1% | 0.023% at the top level, and 0% with a floor, a cap and lambda binding in one allocation (`closed_share_clamps`) | `make test` (`closed_main_path`) |
| Allocator cycles | under 200 | 172 | `make unit-allocator` |
| Issue-rate invariant, all 32 cores waking and a short idle | rise at most the step | held in every window, 245.8 sixteenths issued in the loaded window | `make test` (`closed_wake_all`) |
| Package power after a PL1 step down and up | within 2% in 20 intervals, overshoot at most 5% | settled in 5 and 5 intervals, overshoot 2.01% and 2.72% (110 W to 77 W and back) | `make test` (`closed_limit_step`) |
| Package power after a load step up and down | within 2% in 20 intervals, overshoot at most 5% | settled in 5 and 9 intervals, overshoot 1.89% and 1.70% (90 W limit) | `make test` (`closed_load_step`) |
| Rail over its current limit | at most 2 consecutive samples | 0 samples over with a load step, an integer-to-vector mix step, repeated trips and a trip in every stage window; with a virus, 4 consecutive samples on seed 1, see known issues | `make test` (`closed_rail_step`, `closed_rail_mix`, `closed_rail_repeat`, `dir_rail_trip_stages`, `closed_rail_limit`) |
| A virus never pushes another partition below its minimum, on a shared rail and hotspot | delivered power at or above the minimum | 8.85 W against an 8 W minimum, with the rail and the hotspot binding in 30 of 30 windows | `make test` (`closed_virus_neighbor`) |
| Calibration gain and offset of every rail | within 0.0625 of the plant's gain | worst gain error 0.059 after 62 intervals | `make test` (`closed_calibration`) |
| Every core back at its target after an emergency | the specification's release bound (15 intervals at reset values) | 8 to 11 intervals for a pulse in every stage window | `make test` (`dir_emergency_windows`) |
| Event counters at their largest count at a boundary | count for count | 196,605 counts in two 65,535-cycle windows, every event checked | `make test` (`closed_counter_wrap`) |
| Energy counters per core and partition | equal to the model | equal over six windows, a moved core charged to its old partition | `make test` (`dir_mon_energy`) |
| Monitor read latency | the specification's bound | `COUNTER_LO` 3 to 4 wait states against 4, `LOG_DATA_LO` 3 against 3, and proved | `make test` (`dir_mon_read_walk`), `make formal` |
| Critical reading to the emergency level | 3 cycles | 3 cycles | `make test` (`closed_thermal`) |
| Line and branch coverage of the RTL | 90% each | 96.3% of lines and 93.1% of branches over the whole RTL; per unit in `build/coverage-report.txt`, where the sequencer, the monitor's branches and the shared leaves' branches are below 90% alone | `make coverage` |
| Cover points | every one hit | 19 of 19 | `make coverage` |
| Formal proofs | every proof decided | 7 of 7 proved by k-induction (commit at depth 2, divider 8, hold 24, monitor 4, P-state 4, ramp 1, sequencer 6); no proof of the allocator budget sum | `make formal` |
| Mutants | every row killed, proved or waived (at most two) | 30 rows: 24 killed, 4 proved equivalent (m07, m12, m15, m24), 2 waived (m25, m26) | `make mutants` |
| Lint, default and macro builds | clean | clean, three reasoned waivers in `rtl/lint/verilator.vlt` | `make lint` |
| Latches, loops, undriven and multiply driven nets | none | none | `make elab` |
| `.ci/run` wall time | about half an hour | 28 min 51 s on 8 cores, from a clean clone with an empty HOME (only the README and the test plan changed after that run) | `.ci/run` |

## Synthesis and layout

We run the stock OpenROAD flow with the ASAP7 platform from a work folder
under `/tmp` (`syn/syn.mk`, four cores). One `syn/config.mk` and one
`syn/constraint.sdc` serve the full design and every unit, which `UNIT`
names. The clock is 2,222 ps (450 MHz) with 50 ps of uncertainty, and every
slack is given at the slow (WC) and fast (BC) corners. Synthesis slack is
taken with ideal clocks and without recovery and removal checks, because the
clock and reset trees are not built yet.

The SDC budgets every port with separate maximum and minimum delays:

| Ports | Input delay max / min | Output delay max / min | Reason |
|---|---|---|---|
| Full design, chip ports | 667 / 20 ps | 667 / 20 ps | the cores, regulators and sensor bus use 30 percent of the period on their side |
| Unit run, every port | 889 / 20 ps | 1,333 / -20 ps | each unit-to-unit or unit-to-pad path is split at 40 percent of the period, and hold at 20 ps, measured from the clock pin of one of the unit's flops, which stands for the neighbouring flop on the same balanced tree |
| `emergency_i`, `rst_ni` | false path | | two-flop synchronizer, and a unit's reset release is timed at the top level where its tree is built |

A unit's die is sized by `syn/die_area.sh` for its cells at 45 percent and for
its port count, with pins on M4 to M7, because the shared configuration struct
alone is 3,881 bits. `make pnr` stops after synthesis above 40,000 cells.
Hold is repaired with a 10 ps margin (`HOLD_SLACK_MARGIN`), because slack
repaired to zero on the global-route parasitics moved by up to 11 ps once the
detailed routes were extracted.

### Full design

`make synth` on the RTL before the last merges of this revision (the
estimator select registers, the package loops, the rotating trim and code 11
came after it) ran for 64 minutes, 3,371 MB at its peak.

| Figure | Value |
|---|---|
| Cells | 865,541 |
| Area | 110,681.9 um2 |
| WC setup | +264.0 ps, TNS 0 |
| WC hold | -48.9 ps, TNS -29,932.8 ps, before clock tree and hold repair |
| BC setup | +1,003.1 ps, TNS 0 |
| BC hold | -43.5 ps, TNS -166,873.9 ps, before clock tree and hold repair |
| Endpoints | 81,209 |

Cells and area of each unit with its submodules, from the hierarchical
statistics of the same run:

| Unit | Instances | Cells | Area (um2) | Main parts |
|---|---|---|---|---|
| `hrt_sequencer` | 1 | 889 | 130.3 | |
| `hrt_droop_agent` | 32 | 34,336 (1,072 to 1,104 each) | 4,712.1 | |
| `hrt_monitor` | 1 | 21,945 | 3,549.6 | counters 17,535, log 3,503, two RAM macros |
| `hrt_actuator` | 1 | 43,824 | 5,470.8 | search 11,952 |
| `hrt_calibration` | 1 | 47,342 | 5,874.4 | |
| `hrt_thermal_limiter` | 1 | 54,080 | 7,056.5 | 8 hotspot loops of 2,495 |
| `hrt_ramp_limiter` | 1 | 65,941 | 8,420.8 | blame 18,868 |
| `hrt_config` | 1 | 87,914 | 10,179.9 | registers 51,437, commit check 3,591 (before code 11) |
| `hrt_allocator` | 1 | 91,583 | 11,725.2 | bank 20,345, search 13,234, 4 dividers of 1,335 |
| `hrt_limit_controller` | 1 | 105,092 | 13,049.6 | 4 rail guards of 16,631 to 17,295, 2 package loops of 4,312 |
| `hrt_activity_estimator` | 1 | 312,590 | 40,511.9 | 8 counter blocks of about 16,100, 8 MACs of 9,021, 8 scale blocks of about 6,200, leakage 19,563, post 9,159 |

The estimator is 37% of the area. Its counters and window copies are
required, and the staging registers, mux trees and per-core datapaths that the
cluster pipeline could share were taken out earlier (the estimator section of
`doc/interface.rst`). The commit check with code 11 is 50,158 cells and
5,850 um2 synthesized alone in `hrt_config` (133,676 cells, 15,540 um2, WC
setup +465.7 ps, `make synth UNIT=hrt_config`).

### Units

Figures from synthesis alone, in um2 and ps. A module alone has every port
budgeted as a unit port, so a path from a port that is fed by a flop inside
its unit shows less slack here than it has in the unit.

| Unit, slice or module | Cells | Area | WC setup | WC hold | BC setup | BC hold | Make target |
|---|---|---|---|---|---|---|---|
| `hrt_estimator_post`, before the select registers | 9,190 | 1,060.4 | -266.9 | +8.5 | +542.4 | -25.8 | `make synth UNIT=hrt_estimator_post` |
| `hrt_estimator_post`, after | 8,730 | 1,011.9 | +188.2 | -21.6 | +765.2 | -26.6 | `make synth UNIT=hrt_estimator_post` |
| `hrt_estimator_leakage`, before | 19,359 | 2,277.5 | -36.3 | -39.3 | +661.2 | -35.4 | `make synth UNIT=hrt_estimator_leakage` |
| `hrt_estimator_leakage`, after | 19,375 | 2,284.7 | +68.7 | -39.3 | +708.8 | -35.4 | `make synth UNIT=hrt_estimator_leakage` |
| `hrt_estimator_mac` | 8,980 | 1,015.4 | +11.0 | -48.9 | +678.2 | -40.0 | `make synth UNIT=hrt_estimator_mac` |
| `hrt_estimator_counters` | 16,067 | 2,270.3 | +226.4 | -34.0 | +772.3 | -32.9 | `make synth UNIT=hrt_estimator_counters` |
| `hrt_estimator_scale` | 7,415 | 916.3 | +56.0 | -24.5 | +697.2 | -29.7 | `make synth UNIT=hrt_estimator_scale` |
| `hrt_estimator_cluster_slice` | 32,636 | 4,220.7 | +60.5 | -48.9 | +695.7 | -40.0 | `make synth UNIT=hrt_estimator_cluster_slice` |
| `hrt_config` (with code 11) | 133,676 | 15,540 | +465.7 | -20.6 | +782.7 | -28.1 | `make synth UNIT=hrt_config` |

Hold slack before the clock tree is built is mostly negative, because the
20 ps minimum input delay meets 50 ps of uncertainty and ideal clocks. The
select registers cost stage E one cycle (86 of its 90).

### Layout

Every run is checked by `scripts/pnr_report.sh`, which fails on a missing
report or section, an unparsed line, an unrouted net, a router DRC count above
zero or a negative slack in either scene. Runs used two cores.

| Run | Cells | Area (um2) | Setup WNS / TNS, WC and BC | Hold WNS / TNS, WC and BC | DRC | Unrouted nets | Wall time | Peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|
| `make pnr UNIT=hrt_droop_agent`, second attempt (hold repaired to 0) | 1,470 | 178.8 | +319.6 / 0, +739.4 / 0 | +57.5 / 0, -4.5 / -20.3 | 0 | 0 | 2,707 s | 2,544 MB | fail |
| `make pnr UNIT=hrt_droop_agent`, third attempt (10 ps hold margin) | 1,571 | 186.5 | +291.5 / 0, +718.1 / 0 | +56.1 / 0, -0.2 / -0.2 | 0 | 0 | 1,724 s | 1,948 MB | fail, one endpoint (`primed_q[1]`) |
| `make pnr UNIT=hrt_sequencer` | 1,494 | 174.7 | +568.0 / 0, +717.8 / 0 | +58.1 / 0, +6.2 / 0 | 0 | 0 | 1,715 s | 1,838 MB | pass |
| `make pnr UNIT=hrt_estimator_post` | 10,953 | 1,176.3 | +61.5 / 0, +715.9 / 0 | +52.3 / 0, +5.7 / 0 | 0 | 0 | 2,499 s | 3,134 MB | pass |
| `make pnr UNIT=hrt_estimator_leakage` | 23,249 | 2,572.6 | +31.7 / 0, +704.7 / 0 | +56.1 / 0, +3.8 / 0 | 0 | 0 | 4,107 s | 5,968 MB | pass |
| `make pnr UNIT=hrt_rail_guard` | 20,512 after synthesis | | WC -435.5 / -19,280.7 at global route | | | | | | not finished, fails setup |
| `make pnr UNIT=hrt_monitor` | 21,521 after synthesis | | | | | | | | not finished |

The units and slices of layout are these:

| Unit | Instances | Laid out as | Result |
|---|---|---|---|
| `hrt_droop_agent` | 32 | one agent | fails BC hold by 0.2 ps |
| `hrt_sequencer` | 1 | whole | pass |
| `hrt_activity_estimator` | 1 | `hrt_estimator_post`, `hrt_estimator_leakage`, `hrt_estimator_cluster_slice` (one of eight) | post and leakage pass, the cluster slice was not run |
| `hrt_monitor` | 1 | whole | not finished |
| `hrt_limit_controller` | 1 | `hrt_rail_guard` (one of four) and the rest | the rail guard fails setup, the rest has no slice |
| `hrt_actuator`, `hrt_calibration`, `hrt_thermal_limiter`, `hrt_ramp_limiter`, `hrt_config`, `hrt_allocator` | 1 each | above 40,000 cells, no slice wrapper yet | not run |

### Gate-level checks

`make gate-sim` (the directed test `dir_gate_smoke`, with a droop, a commit
and one full interval sequence) and `make gate-reset` have no result. Icarus
ran out of a 10 GB memory cap while compiling the 865,541-cell netlist, and
Verilator was stopped at 8.2 GB, still in its front end, when the machine ran
short of memory.

## Known issues

Failing tests, missed targets and features not yet built, each with its
reason. The failing tests are also listed in `dv/known_failures.txt`, so they
run and are reported but do not fail `make test`.

Control loops and guarantees:

- `closed_rail_limit` fails on seed 1: rail 0 is over its 50 A limit for 4
  consecutive samples with eight virus cores in `.ci/run` (6 consecutive, 10
  in all, on the build before the estimator select registers), against a
  target of 2. On that earlier build seeds 2 and 3 showed 0 samples over, and
  so did seed 1 with the test holding the P-state policy off. The test passed before the P-state relief
  rule was merged, so it is a regression of this revision. The likely cause
  is that a P-state step up raises a core's issue rate at once, without a
  grant and without being charged against `RAMP_STEP`. Not yet fixed.
- The neighbour of a power virus keeps its minimum in delivered plant power
  (8.85 W against 8 W in `closed_virus_neighbor`, seed 1), but its share
  falls to 7.83 W in one window of 30, where its estimated demand reads below
  the minimum (7.68 W estimated against 9.34 W drawn in one window on seed 1
  of the test's own branch). The allocation rule gives a partition the lower
  of its minimum and its demand, so the share check follows that rule.
- `closed_calibration` passes on seeds 1 to 3 with little margin (worst gain
  error 0.059 on seed 1 against a bound of 0.0625) and fails on seed 5 (rail
  2, 0.0676), with the gain still moving after 62 intervals. The offset step
  absorbs the error at the present load, so the gain learns mostly just after
  load changes, and the regulator's ring makes the windows after a step
  unusable. A faster rule is not built.
- Once the long-window average has reached PL1, the package target returns
  to PL2 only after the average falls a sixteenth below PL1.
- The reset values of `PL1_KP`, `PL2_KP` (0x0400), `PL1_KI`, `PL2_KI`
  (0x0200) and `PL2_SHIFT` (2) are not the design values of the package loop
  analysis (0, 0x0400 and 5), so firmware must program them.
- Stage X dithers each core's budget by up to 31/32 of a level step, so one
  core may draw that much above its own budget. The guard-level search has no
  dither.
- The ramp limiter's boundary clamp compares usage with the cap as if the
  core ran at P-state 0, so a slowed core is pulled up at every boundary and
  released by grants. Its release bound after an emergency holds only while
  cores stay at P-state 0, and at full demand the grants alternate between
  nearly the step and nearly nothing, because stage R counts the grants of
  the last boundary as slack.
- The ramp limiter's rotation pointer stays in place in an interval whose
  trim granted nothing, rather than advancing every interval.
- Droop blame compares the last complete 64-cycle span with the one before
  it, so a droop in the same span as an activity step (up to 63 cycles after
  it) can be charged to another core of the rail.
- With the rail model unprogrammed (`RAIL_LOAD_GAIN` at 0) a virus can hold
  a rail over its limit (72 samples on rail 0 in an earlier setup of the
  virus test) and push its neighbour to 4.0 W against an 8 W minimum. The
  rail guard needs its model programmed from the plant.
- The `RAIL_MIN` check truncates each partition's minimum per core, so a
  rail's guaranteed sum can read up to n(p, r) - 1 LSB per partition below
  the exact fraction. The check adds 50,158 cells and 5,850 um2 to
  `hrt_config` (synthesis of `hrt_config` alone).
- With a small `RAIL_RISE` the rail budgets can hold each other down through
  the package sum (seen with 8 W, every rail near 5.5 W). The rail tests use
  24 W. From reset the rail loop alone takes more than a thousand intervals
  to come down from full scale.

Testbench and simulator:

- Verilator 5.052 can miss a fall of `rst_ni` made by a blocking assignment
  in a process that a falling clock edge resumed, so no asynchronous reset
  acts before the next rising edge. The reset tests drop `rst_ni` away from
  the clock edges. `reset_dut` in the testbench still asserts it right after
  a falling edge.
- The first rising clock edge of a top-level run is not checked by any
  assertion. The simulator applies an asynchronous reset only on an edge, so
  logic behind a reset synchronizer that starts at 0 holds its random state
  until that edge, where silicon would already be in reset.
- On a rail that the captured rail budget cuts, the allocation check bounds
  each core budget only from above. The rail cut itself is not modelled.
- The unit benches were written by the designers of their units, so they are
  not independent of the RTL in the way the top-level tests are.
- The specification does not state when a monitor write takes effect, the
  reset value of a core's blamed partition, whether a critical reading also
  sets EMERGENCY, the answer time of an error in the monitor range, which
  voltage sample the estimator takes for leakage, or whether the compare of
  the last faulted cycle shows in the first cycle after a sensor fault
  clears. The tests use the readings described in the verification plan.

Verification:

- No formal proof of the allocator budget sum. A harness with the search and
  the divider cut to free models was undecided in every form tried (details
  in `doc/verification.rst`), so the sum is checked by assertions in
  simulation only. The ramp proof covers the stage R trim, and the trim of the
  delivered grants at the boundary is checked in simulation only.
- m25 and m26 are waived (equivalent by reading, deeper than eqy's induction
  reaches over the ramp limiter).
- Coverage meets its target over the whole RTL, but three units are below
  90% on their own: the sequencer (75.0% of lines, 84.6% of branches), the
  monitor (85.2% of branches) and the shared leaves (65.0% of branches,
  mostly branches of the PI block on its `Feedforward` parameter, which is
  fixed per instance, so each instance leaves the other arm unhit).

Synthesis and layout:

- `make synth` figures are from the RTL before the last merges of this
  revision, so they do not include the estimator select registers, the
  package loop and P-state changes, the rotating trim or the code 11 check.
- `make pnr UNIT=hrt_droop_agent` fails after three attempts. The third
  (10 ps hold margin) routed with 0 DRC violations and 0 unrouted nets but
  has BC hold slack of -0.2 ps on `primed_q[1]`, which had +10.9 ps on the
  global-route parasitics.
- `make pnr UNIT=hrt_rail_guard` misses WC setup by 435.5 ps (TNS
  -19,280.7 ps) at global route, from the coefficient select of the
  configuration through the multiply into `product_b_q`. The select must be
  registered ahead of the multiply. The run did not finish.
- Six units are above 40,000 cells and have no slice wrapper, so they are
  not laid out (actuator, calibration, thermal limiter, ramp limiter,
  configuration, allocator), nor is the rest of the limit controller. The
  estimator cluster slice and the monitor have no layout result.
- `make gate-sim` and `make gate-reset` have no result, because neither the
  Verilator nor the Icarus build of the 865,541-cell netlist fitted in the
  memory the shared machine could spare.
- Every unit takes the whole configuration struct, so unit dies are set by
  their port count (3,907 port bits for the droop agent, 8,924 for the
  monitor).

## Mutants

`scripts/mutants_draw.py` drew 30 one-line faults once, half in control and
half in datapath lines, and wrote them with the test that must catch each to
`dv/mutants/mutants.tsv`. These are deliberate test bugs, applied only to a
copy of the tree by `scripts/mutants_run.py`, never to the product. A build
error or a wall-clock time-out is never counted as a kill. Rows leave the
table only when their line is gone: m04 and m05 (actuator), m14 (estimator),
m19 (thermal limiter) and m32 (stage X search). Later draws added m31 and
m32, then m33 and m34, then m35, each limited to the units that had lost rows.

The runner finds each row's line by its old text, so lines moved by other
changes are still found, and a row whose text is gone or that does not build
fails the run until it leaves the table. A row marked equivalent has its eqy
proof run on every copy, and its test still runs. The run fails when more
than two rows are waived or a row is neither killed, proved nor waived.
`make ci` runs every row.

| Unit | Rows | Killed | Proved equivalent with eqy | Waived |
|---|---|---|---|---|
| droop agent | 2 | 2 | 0 | 0 |
| actuator | 3 | 3 | 0 | 0 |
| configuration | 4 | 3 | 1 (m07) | 0 |
| sequencer | 1 | 1 | 0 | 0 |
| activity estimator | 4 | 3 | 1 (m12) | 0 |
| calibration | 2 | 1 | 1 (m15) | 0 |
| limit controller | 2 | 2 | 0 | 0 |
| thermal limiter | 2 | 2 | 0 | 0 |
| allocator | 4 | 3 | 1 (m24) | 0 |
| ramp limiter | 3 | 1 | 0 | 2 (m25, m26) |
| monitor | 3 | 3 | 0 | 0 |
| all | 30 | 24 | 4 | 2 |

m07, m12, m15 and m24 change the reset value of a register that is loaded
before any qualified read, and eqy proves each equivalent from reset. m25 and
m26 are of the same kind in the ramp limiter, where load and first read are
33 and about 50 cycles apart, deeper than eqy's induction reaches over the
whole limiter, so both are waived with that reason in the table. m11 sets the
estimator's walk step to all ones on an abort. It does not change the
outputs, and two eqy runs could not decide it, so the estimator now asserts
that the idle walk rests at step 0, which the estimator bench's abort case
trips. m20 is killed by the thermal bench starting stage E right after an
abort and in the cycle of a done.
