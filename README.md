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
  back up after relief windows, a step up that raises the level so the core
  gains no issue slots without a grant, and the handshake with a timeout.
- Activity estimator: 32 x 16 windowed event counters, one MAC pipeline per
  cluster for the standardized linear model, one full-rate stage shared by the
  eight clusters, one bilinear leakage interpolator, full-rate demand capped
  by the non-budget levels.
- Calibration of a gain and an offset per rail against regulator energy with
  bounded steps. The gain learns from the difference between two load levels,
  so the offset cancels out of its update, and the windows just after a load
  change (`CAL_SETTLE`) are skipped while the regulator rings.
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
- Allocator: size parameters for cores, partitions, rails and power width,
  weighted max-min shares with floors and caps by bisection,
  scaled minimums, proportional split through per-partition reciprocals from a
  radix-4 divider, per-rail cut above the guaranteed portions, 172 cycles worst
  case.
- Ramp limiter: decreases to target, reclaim, slack charged against the step,
  all counted in issue slots at each core's P-state, round-robin grants per
  partition, a second pass and a trim to the step that start from a pointer
  moved at every stage R, the boundary clamp before each boundary, no grant
  at a boundary to a core its rail guard tripped in the window, droop blame
  over the rail by power-weighted activity, allowance penalties.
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
| Estimate against the floating-point model | 0.25% of full scale | 0.036% of full scale at the top level | `make test` (`closed_main_path`) |
| Share against the weighted max-min model | 1% | 0.024% at the top level, and 0% with a floor, a cap and lambda binding in one allocation (`closed_share_clamps`) | `make test` (`closed_main_path`) |
| Allocator cycles | under 200 | 172 | `make unit-allocator` |
| Issue-rate invariant, all 32 cores waking and a short idle | rise at most the step | held in every window, 239.1 sixteenths issued in the loaded window | `make test` (`closed_wake_all`) |
| Package power after a PL1 step down and up | within 2% in 20 intervals, overshoot at most 5% | settled in 6 and 7 intervals, overshoot 1.77% and 1.48% (110 W to 77 W and back) | `make test` (`closed_limit_step`) |
| Package power after a load step up and down | within 2% in 20 intervals, overshoot at most 5% | settled in 5 and 9 intervals, overshoot 1.59% and 1.76% (90 W limit) | `make test` (`closed_load_step`) |
| Rail over its current limit | at most 2 consecutive samples | 0 samples over on every rail with a virus (rail 0 at 36.2 W), a load step, an integer-to-vector mix step, repeated trips (rail budget at most 79.1 W, trips in 6 of 6 vector blocks) and a trip in every stage window | `make test` (`closed_rail_limit`, `closed_rail_step`, `closed_rail_mix`, `closed_rail_repeat`, `dir_rail_trip_stages`) |
| A virus never pushes another partition below its minimum, on a shared rail and hotspot | delivered power at or above the minimum | 8.88 W against an 8 W minimum, with the rail and the hotspot binding in 30 of 30 windows | `make test` (`closed_virus_neighbor`) |
| Calibration gain and offset of every rail | within 0.0625 of the plant's gain | worst gain error 0.0246 and worst offset error 0.50 W after 62 intervals | `make test` (`closed_calibration`) |
| Every core back at its target after an emergency | the specification's release bound (15 intervals at reset values) | 8 to 11 intervals for a pulse in every stage window | `make test` (`dir_emergency_windows`) |
| Event counters at their largest count at a boundary | count for count | 196,605 counts in two 65,535-cycle windows, every event checked | `make test` (`closed_counter_wrap`) |
| Energy counters per core and partition | equal to the model | equal over six windows, a moved core charged to its old partition | `make test` (`dir_mon_energy`) |
| Monitor read latency | the specification's bound | `COUNTER_LO` 3 to 4 wait states against 4, `LOG_DATA_LO` 3 against 3, and proved | `make test` (`dir_mon_read_walk`), `make formal` |
| Critical reading to the emergency level | 3 cycles | 3 cycles | `make test` (`closed_thermal`) |
| Line and branch coverage of the RTL | 90% each | 98.0% of lines and 98.3% of branches over the whole RTL, every unit at 90% or above (lowest configuration at 93.7% of lines, limit controller at 93.8% of branches) | `make coverage` |
| Cover points | every one hit | 19 of 19 | `make coverage` |
| Formal proofs | every proof decided | 8 of 8 proved by k-induction (allocator budget sum at depth 4 at 8 cores, 4 partitions, 2 rails and a 4-bit power, commit at depth 2, divider 8, hold 24, monitor 4, P-state 4, ramp 1, sequencer 6) | `make formal` |
| Mutants | every row killed, proved or waived (at most two) | 30 rows: 24 killed, 4 proved equivalent (m07, m12, m15, m24), 2 waived (m25, m26) | `make mutants` |
| Lint, default and macro builds | clean | clean, three reasoned waivers in `rtl/lint/verilator.vlt` | `make lint` |
| Latches, loops, undriven and multiply driven nets | none | none | `make elab` |
| `.ci/run` wall time | about half an hour | 45 min 4 s on 8 cores, from a clean clone with an empty HOME: lint and elab about 1 min, the unit benches, the top-level build and tests and the coverage report about 16 min (11 of them the top-level build), `make formal` 12.5 min (most of it the allocator proof) and `make mutants` about 16 min. Only the README changed after that run | `.ci/run` |

`make test-seeds SEEDS="2 3"` runs every top-level test on more seeds from one
build without coverage. On this revision seed 2 passed 41 of 41 and seed 3
passed 40 of 41. The closed-loop figures on the three seeds (seed 1 from
`make test` in `.ci/run`):

| Test | Figure | Seed 1 | Seed 2 | Seed 3 |
|---|---|---|---|---|
| `closed_limit_step` | settled down and up (intervals), overshoot down and up | 6, 7, 1.77%, 1.48% | 5, 3, 2.55%, 2.05% | 6, 7, 1.53%, 2.18% |
| `closed_load_step` | settled up and down (intervals), overshoot up and down | 5, 9, 1.59%, 1.76% | 5, 10, 1.82%, 0.84% | 5, 10, 1.34%, 1.07% |
| `closed_rail_limit`, `_step`, `_mix`, `_repeat` | longest run over the limit on any rail | 0 | 0 | 0 |
| `closed_virus_neighbor` | neighbour's delivered power, lowest share, windows with rail and hotspot binding | 8.88 W, 7.59 W, 30 | 8.94 W, 7.55 W, 28 | 8.90 W, 7.59 W, 0 (fails, see known issues) |
| `closed_calibration` | worst gain error, worst offset error | 0.0246, 0.50 W | 0.0249, 0.59 W | 0.0361, 0.70 W |
| `closed_min_scaled` | largest core budget sum against 58 W | 57.95 W | 57.95 W | 57.95 W |
| `closed_thermal` | critical reading to the emergency level | 3 cycles | 3 cycles | 3 cycles |
| `closed_pstate` | steps down and up per core, timeout interrupt | 7, 7, 302 cycles | 7, 7, 302 cycles | 7, 7, 302 cycles |
| `dir_emergency_windows` | release after a pulse in each stage window, bound 15 | 8 to 11 | 8 to 11 | 8 to 11 |
| `closed_main_path` | estimate error, share error | 0.036%, 0.024% | 0.034%, 0.021% | 0.041%, 0.022% |
| `closed_blame_mix` | droops charged to the switching and the steady partitions | 1, 0 | 1, 0 | 1, 0 |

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

`make synth` on the RTL at the start of this revision (before the calibration
rule, the ramp limiter's trip hold and P-state slots, the allocator's size
parameters and the rail guard's settings registers) ran for 67 minutes at two
cores, 3.5 GB at its peak. Two earlier starts were stopped by the kernel when
the machine ran out of memory.

| Figure | Value |
|---|---|
| Cells | 928,375 |
| Area | 118,063.0 um2 |
| WC setup | -534.7 ps, TNS -20,148.6 ps |
| WC hold | -48.9 ps, TNS -30,238.9 ps, before clock tree and hold repair |
| BC setup | +887.1 ps, TNS 0 |
| BC hold | -43.5 ps, TNS -169,851.0 ps, before clock tree and hold repair |
| Endpoints | 83,537 |

The WC setup miss is in the package loops. The PL1 limit of the active
configuration goes through the PL1 hold compare and the target select into the
ceiling (two saturating adds and a minimum), and from there through the PI
block's output cap into `u_pl1_loop/out_max_q`, 2,668.7 ps in all. The
previous full synthesis, on RTL from before the present package loops, had
+264.0 ps. The fix is to register the target and the ceiling ahead of the
start of stage L. It is not built yet.

Cells and area of each unit with its submodules, from the hierarchical
statistics of the same run:

| Unit | Instances | Cells | Area (um2) | Main parts |
|---|---|---|---|---|
| `hrt_sequencer` | 1 | 889 | 130.3 | |
| `hrt_monitor` | 1 | 22,155 | 3,568.2 | counters 17,712, log 3,536, two RAM macros |
| `hrt_droop_agent` | 32 | 35,725 (1,116 to 1,129 each) | 4,817.7 | |
| `hrt_calibration` | 1 | 47,342 | 5,874.4 | |
| `hrt_thermal_limiter` | 1 | 54,728 | 7,205.4 | 8 hotspot loops of 2,584 |
| `hrt_actuator` | 1 | 55,575 | 6,768.4 | search 15,032, 32 P-state blocks of 563 |
| `hrt_ramp_limiter` | 1 | 65,268 | 8,356.6 | blame 19,031 |
| `hrt_allocator` | 1 | 91,254 | 11,669.0 | bank 20,345, search 13,234, 4 dividers of 1,335 |
| `hrt_limit_controller` | 1 | 109,599 | 13,714.1 | 4 rail guards of 16,545 to 17,020 and their rail loops of 4,665, 2 package loops of 5,451 |
| `hrt_config` | 1 | 133,804 | 15,497.2 | registers 51,415, commit check 49,503 |
| `hrt_activity_estimator` | 1 | 312,031 | 40,460.7 | 8 counter blocks of about 16,100, 8 MACs of 9,021, 8 scale blocks of about 6,200, leakage 19,666, post 8,493 |

The estimator is 34% of the area. Its counters and window copies are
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
| `hrt_actuator` (at 9ac008c) | 54,674 | 6,676.0 | +86.2 | -48.9 | +691.5 | -40.0 | `make synth UNIT=hrt_actuator` |
| `hrt_calibration` (at 9ac008c, before the two-level rule) | 47,080 | 5,850.6 | -210.8 | -19.4 | +574.3 | -27.1 | `make synth UNIT=hrt_calibration` |
| `hrt_thermal_limiter` (at 9ac008c) | 57,747 | 7,541.4 | +471.2 | -48.9 | +699.1 | -40.0 | `make synth UNIT=hrt_thermal_limiter` |
| `hrt_ramp_limiter` (at 9ac008c) | 65,654 | 8,438.0 | -433.4 | -48.9 | +457.5 | -40.0 | `make synth UNIT=hrt_ramp_limiter` |
| `hrt_allocator` (at 9ac008c) | 92,208 | 11,745.5 | +95.6 | -36.7 | +707.2 | -34.3 | `make synth UNIT=hrt_allocator` |
| `hrt_limit_controller` (at 9ac008c) | 111,541 | 13,918.8 | -1,239.1 | -48.9 | +86.0 | -40.0 | `make synth UNIT=hrt_limit_controller` |
| `hrt_rail_guard`, before the settings registers | 21,362 | 2,657.2 | -212.2 | -48.9 | +546.7 | -40.0 | `make synth UNIT=hrt_rail_guard` |
| `hrt_rail_guard`, after | 20,050 | 2,561.9 | +178.7 | -48.9 | +758.9 | -40.0 | `make synth UNIT=hrt_rail_guard` |
| `hrt_allocator_divider_slice` | 5,340 | 678.3 | +623.7 | -21.7 | +738.2 | -27.9 | `make synth UNIT=hrt_allocator_divider_slice` |
| `hrt_limit_package_slice` | 11,577 | 1,492.0 | +204.1 | -19.4 | +673.5 | -27.1 | `make synth UNIT=hrt_limit_package_slice` |
| `hrt_allocator_search` | 13,229 | 1,706.0 | -46.1 | -19.4 | +651.3 | -27.1 | `make synth UNIT=hrt_allocator_search` |
| `hrt_actuator_search` | 14,447 | 1,760.8 | +230.2 | +5.2 | +776.2 | -25.8 | `make synth UNIT=hrt_actuator_search` |
| `hrt_actuator_pstate_slice` | 17,455 | 2,059.8 | +523.5 | -17.3 | +688.6 | -25.8 | `make synth UNIT=hrt_actuator_pstate_slice` |
| `hrt_ramp_blame` | 19,015 | 2,749.7 | -343.8 | -48.9 | +507.6 | -40.0 | `make synth UNIT=hrt_ramp_blame` |
| `hrt_allocator_bank` | 20,459 | 2,601.2 | +686.1 | -48.9 | +765.1 | -40.0 | `make synth UNIT=hrt_allocator_bank` |
| `hrt_thermal_hotspot_slice` | 22,171 | 2,998.5 | +536.7 | -19.4 | +695.0 | -27.1 | `make synth UNIT=hrt_thermal_hotspot_slice` |

Hold slack before the clock tree is built is mostly negative, because the
20 ps minimum input delay meets 50 ps of uncertainty and ideal clocks. The
select registers cost stage E one cycle (86 of its 90).

The WC setup misses at unit level are these. In the ramp limiter the
16-term window sum of the blame history feeds the compare with
`BLAME_COUNT` and then every history and penalty register, so the sum needs a
register stage. In the calibration unit a 4-input add of the estimates follows
the port budget (the unit was rewritten after this run and not synthesized
again). In the allocator search the weight goes straight into a multiply
(+95.6 ps inside the allocator). The limit controller's path is the PL1 target
and ceiling path of the full design, with the unit's port budget on top.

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
| `make pnr UNIT=hrt_rail_guard`, before the settings registers | 20,512 after synthesis | | WC -435.5 / -19,280.7 at global route | | | | | | not finished, fails setup |
| `make pnr UNIT=hrt_rail_guard`, with the settings registers | 20,050 after synthesis | | WC +64.2 / 0 at global route | | 353 after the second pass of detailed routing | | over 5,286 s to global route | 6.2 GB in detailed routing | not finished, stopped in detailed routing |
| `make pnr UNIT=hrt_monitor` | 21,521 after synthesis (3,506.3 um2) | | WC -382.2 / -58,610.0 at detailed placement, -336.0 on 305 endpoints after clock tree repair | | | | 49 min to the stop | 844 MB | fails setup, stopped after the clock tree |
| `make pnr UNIT=hrt_allocator_divider_slice` | 6,574 | 761.7 | +534.6 / 0, +707.8 / 0 | +46.7 / 0, +6.1 / 0 | 0 | 0 | 2,110 s | 3,324 MB | pass |

The units and slices of layout are these:

| Unit | Instances | Laid out as | Result |
|---|---|---|---|
| `hrt_droop_agent` | 32 | one agent | fails BC hold by 0.2 ps |
| `hrt_sequencer` | 1 | whole | pass |
| `hrt_activity_estimator` | 1 | `hrt_estimator_post`, `hrt_estimator_leakage`, `hrt_estimator_cluster_slice` (one of eight) | post and leakage pass, the cluster slice was not run |
| `hrt_monitor` | 1 | whole | fails WC setup by 336.0 ps after the clock tree (`reg_req_i` through the counter read decode into `u_counters/stretch_charged`), stopped there |
| `hrt_limit_controller` | 1 | `hrt_rail_guard` (one of four), `hrt_limit_package_slice` (the two package loops) | the rail guard meets setup at global route and did not finish routing, the package slice is synthesized only |
| `hrt_actuator` | 1 | `hrt_actuator_search`, `hrt_actuator_pstate_slice` (the 32 P-state blocks) | synthesized only, the rest of the unit (22,277 cells) needs an RTL split |
| `hrt_allocator` | 1 | `hrt_allocator_divider_slice` (the 4 dividers), `hrt_allocator_search`, `hrt_allocator_bank` | the divider slice passes, the search and bank are synthesized only, the rest of the unit (53,085 cells) needs an RTL split |
| `hrt_thermal_limiter` | 1 | `hrt_thermal_hotspot_slice` (the 8 hotspot loops) | synthesized only, the rest (35,578 cells) is not a module yet |
| `hrt_ramp_limiter` | 1 | `hrt_ramp_blame` | synthesized only (WC setup -343.8 ps), the rest (46,832 cells) needs an RTL split |
| `hrt_calibration`, `hrt_config` | 1 each | no slice, an RTL split along existing functions is needed (per-rail datapath, register copies and the rail check) | not run |

The slice wrappers in `syn/slices/` instantiate the unit's own submodules
unchanged, with the unit's parameters and constant ties.

The units that still have logic above 40,000 cells outside any submodule need
an RTL split along functions they already have:

- actuator: a levels block (emergency, fast sources, grant application, slow
  level and available slots, 22,277 cells) beside the P-state blocks and the
  search,
- calibration: one datapath block per rail (about 11,800 cells each),
- thermal limiter: sensor capture and scan, and the core levels (35,578 cells
  together),
- ramp limiter: reclaim and slack, the grant passes and trim, and the
  boundary clamp (46,832 cells together), beside the blame,
- configuration: the shadow registers, the active and window copies, the
  field checks and the rail check (registers 51,415 and check 49,503 cells),
- allocator: demand capture and bounds, and result collection (53,085 cells
  together), beside the bank, search and dividers,
- limit controller: the per-rail sample path, and the package averages with
  stage L, beside the rail guards.

### Gate-level checks

`make gate-sim` (the directed test `dir_gate_smoke`, with a droop, a commit
and one full interval sequence) and `make gate-reset` have no result on the
full netlist. Icarus ran out of a 10 GB memory cap while compiling the
865,541-cell netlist of the earlier revision, and Verilator was stopped at
8.2 GB, still in its front end. Both scripts now simulate combinational cells
as assigns of their library gates (`dv/gate/cell_assigns.py`) and run each
step under a memory cap (`GATE_MEMORY_GB`, 9 GB by default), and `gate-sim`
can verilate the large modules as hierarchical blocks (`GATE_HIER_CELLS`). On
the 21,362-cell rail guard netlist the assigns cut the Icarus compile from
273 to 193 MB and the Verilator front end from 455 to 193 MB, which scales to
about 7.9 GB and 7.5 GB for the full design. The rewrite has not been shown
equivalent to the cell models (a Yosys equivalence run proved 459 signals and
refuted none before its 900 s limit). The netlist of this revision's full
synthesis was ready too late for either check to run on it.

## Known issues

Failing tests, missed targets and features not yet built, each with its
reason. The failing tests are also listed in `dv/known_failures.txt`, so they
run and are reported but do not fail `make test`.

Control loops and guarantees:

- The neighbour of a power virus keeps its minimum in delivered plant power
  (8.88 W against 8 W in `closed_virus_neighbor`, seed 1), but its share
  can fall below 8 W in a window where its estimated demand reads below the
  minimum (7.59 W on seed 1). Its demand read up to 15% under its drawn
  power in windows where its cores were not cap-limited, while the rail 0
  calibration gain was still rising at `CAL_GAIN_STEP` (traced on the
  revision before the new calibration rule). The allocation rule gives a
  partition the lower of its minimum and its demand, so the share check
  follows that rule and the delivered power is the independent check.
- `closed_virus_neighbor` fails on seed 3 (`make test-seeds`): the hotspot
  stays at about 58 C and never reaches its limit, so the rail and the
  hotspot bind together in 0 of 30 windows against the 20 the test needs to
  be a shared-hotspot case. The neighbour's delivered power stays at 8.90 W
  or more against its 8 W minimum. The test sets a fixed thermal limit of
  60 C, and on this seed the rail limit holds the die under it. The cause
  of the difference from seeds 1 and 2 was not traced. The test passes on
  seeds 1 and 2 and is not in `dv/known_failures.txt`, which serves seed 1.
- The calibration test's plant has a gain that depends on the load through
  the rail voltage (1.384 at heavy load and 1.414 at light on one rail) and
  an offset that moves with temperature, so the gain learned from two load
  levels is a chord of the plant. `closed_calibration` passes on seeds 1 to 6
  with a worst gain error of 0.0363 against 0.0625 (seed 3, rail 3), run on
  the calibration rule's own revision with `scripts/run_top.sh`.
- With `CAL_SETTLE` above 0, a load that changes by an eighth or more in
  every window leaves no window to learn from, and the gain and offset hold.
- Once the long-window average has reached PL1, the package target returns
  to PL2 only after the average falls a sixteenth below PL1.
- Stage X dithers each core's budget by up to 31/32 of a level step, so one
  core may draw that much above its own budget. The guard-level search has no
  dither.
- At full demand the ramp limiter's grants tend to alternate between nearly
  the step and nearly nothing, because stage R counts the grants of the last
  boundary as slack. The release bound after an emergency holds at any
  P-state while targets and P-states hold still.
- After a P-state step up, grants applied before the next stage X are bounded
  by the target level computed at the old P-state, so a core that gets both
  can run up to 1/(8 - p) above its budget until stage X runs. A grant
  applied in the cycle of a step-up acknowledge is lost.
- A core tripped by its rail guard gets no grant at the next boundary, so its
  release starts one window later. The hold does not set `withheld_o`.
- The rail guard trips one core per evaluation (every 64 cycles) while the
  regulator current is still rising. In `closed_rail_limit` on the revision
  before the trip hold, this let rail 0 stay over its limit for 4
  consecutive samples. The trip hold removed the grants that fed that rise,
  and the test now shows 0 samples over, but the guard's own response was not
  changed.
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
- `closed_pstate` feeds its P-state request model with the actuator's target
  level, an internal signal of the design, so that model's step decisions are
  not independent of the design. The gate-level build takes the same signal
  from the netlist's wires.
- Under a load average near 35, `dir_commit_random`, `dir_emergency_windows`,
  `closed_rail_step` and `closed_share_clamps` went past the 900 s wall-clock
  limit of one test (about 2 minutes each on a quiet machine). A test stopped
  that way fails and writes no coverage file, so `make coverage` cannot
  complete.
- The specification does not state when a monitor write takes effect, the
  reset value of a core's blamed partition, whether a critical reading also
  sets EMERGENCY, the answer time of an error in the monitor range, which
  voltage sample the estimator takes for leakage, or whether the compare of
  the last faulted cycle shows in the first cycle after a sensor fault
  clears. The tests use the readings described in the verification plan.

Verification:

- The allocator budget sum is proved only at 8 cores, 4 partitions, 2 rails
  and a 4-bit power, with the lambda search and the divider lanes cut to
  their contracts. The 32-core, 20-bit case is argued from the parameterized
  one, not proved. The allocator at its default size was shown equal to the
  allocator before the size parameters with Yosys's equivalence passes
  (9,458 of 9,458 points, 28 minutes); that run is not a committed check,
  because eqy did not finish on it.
- The allocator proof takes about 12 minutes within `make formal` (its
  `.sby` file allows 1,800 s), which is most of the time of `make formal`.
  With it `.ci/run` took 45 minutes, above the half hour it aims at. The
  top-level build (11 minutes), the formal proofs (12.5 minutes) and the
  mutant builds (about 16 minutes) take the time. No build is shared between
  the tests and the mutants yet.
- The ramp proof covers the stage R trim, and the trim of the delivered
  grants at the boundary is checked in simulation only.
- m25 and m26 are waived (equivalent by reading, deeper than eqy's induction
  reaches over the ramp limiter).
- Coverage points are keyed by file, line, column and arm, so the hits of
  every instance and parameter value add up. A branch on a parameter counts
  as taken when any instance takes it. Before this revision each parameter
  value was counted apart, and the figures of the two revisions are not
  directly comparable.
- Verilator 5.052 emits no coverage counter for an `if` arm whose body is a
  function `return`. Those arms of the monitor log are excluded, and the same
  arms in the limit controller, rail guard, ramp limiter and thermal limiter
  count as unhit.

Synthesis and layout:

- The full design misses WC setup by 534.7 ps (TNS -20,148.6 ps) at
  synthesis (`make synth` on the RTL at the start of this revision), on the
  PL1 target and ceiling path of the limit controller into
  `u_pl1_loop/out_max_q`. The target and ceiling must be registered ahead of
  stage L. Not fixed.
- At unit level (`make synth UNIT=<unit>` on the same RTL) the ramp limiter
  misses WC setup by 433.4 ps (the blame window sum), the limit controller by
  1,239.1 ps (the same PL1 path), the calibration unit by 210.8 ps (before its
  rewrite) and the allocator search alone by 46.1 ps. Not fixed.
- `make pnr UNIT=hrt_droop_agent` fails after three attempts. The third
  (10 ps hold margin) routed with 0 DRC violations and 0 unrouted nets but
  has BC hold slack of -0.2 ps on `primed_q[1]`, which had +10.9 ps on the
  global-route parasitics.
- `make pnr UNIT=hrt_rail_guard` with the settings registers met WC setup at
  global route (+64.2 ps) and was stopped in detailed routing with 353
  violations after its second pass, so it has no result.
- `make pnr UNIT=hrt_monitor` misses WC setup by 336.0 ps on 305 endpoints
  after the clock tree, from `reg_req_i` through the counter read decode into
  `u_counters/stretch_charged`. The read strobe must be registered before it
  gates the accumulators. The run was stopped there.
- Only the allocator divider slice of the new slices was laid out. The
  estimator cluster slice, the package slice, the hotspot slice, the P-state
  slice, the two searches, the bank and the blame have synthesis figures
  only, because free memory on the shared machine stayed under 10 GB for
  most of the time they could have run.
- The rest of the actuator, allocator, thermal limiter, ramp limiter and
  limit controller, and the calibration and configuration units, have no
  slice of at most 40,000 cells until their RTL is split along existing
  functions (the list under Layout).
- `make gate-sim` and `make gate-reset` have no result on the full netlist.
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
