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
  staggered grant increments, budget-to-level search in stage X, guard levels
  for the guaranteed portions, available-slot counting, P-state policy and
  handshake with a timeout.
- Activity estimator: 32 x 16 windowed event counters, one MAC pipeline per
  cluster for the standardized linear model, one bilinear leakage
  interpolator, full-rate demand capped by the non-budget levels.
- Calibration of a gain and an offset per rail against regulator energy with
  bounded steps.
- Limit controller: rail power per sample, PL1 and PL2 averages, a peak-current
  PI loop per rail, the two-stage rail trip, dropout handling, PL1 and PL2 PI
  loops with anti-windup, package budget less the reserve.
- Thermal limiter: sensor capture with validity and staleness, hotspot maximum,
  a PI loop per hotspot, critical limit to the emergency path.
- Allocator: weighted max-min shares with floors and caps by bisection,
  scaled minimums, proportional split through per-partition reciprocals from a
  radix-4 divider, per-rail cut above the guaranteed portions, 172 cycles worst
  case.
- Ramp limiter: decreases to target, reclaim, slack charged against the step,
  round-robin grants per partition, the boundary clamp before each boundary,
  droop blame over the rail by power-weighted activity, allowance penalties.
- Configuration: APB4 slave, shadow, active and window sets, a registered
  commit check with ten rejection codes, lock bits. Sequencer with per-stage
  watchdogs.
- Monitor: timestamped 128-entry event log in RAM, 120 64-bit counters in RAM
  updated once per interval, write-one-to-clear interrupts.

## Running the checks

Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible and SymbiYosys
must be on the path, and `FLOW_HOME` must point at the OpenROAD flow (the lint
of the macro build reads the ASAP7 RAM blackbox from there). Everything is
built under `build/`. The test command is `make ci`, which `.ci/run` calls.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `elab`, `test` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on `rtl/hrt_pmc.f`, with and without `HRT_ASAP7_MACROS` |
| `make elab` | Yosys reads the design and fails on any latch, logic loop, undriven or multiply driven net |
| `make test` | every unit bench under `dv/unit/` and every top-level test, ending with `N passed, N failed` |
| `make unit-<name>` | one unit bench, for example `make unit-droop_agent` |
| `make top TEST=<name>` | one top-level test on the common binary |
| `make mutants` | every row of `dv/mutants/mutants.tsv` on a copy of the tree |
| `make formal` | the SymbiYosys proofs under `formal/` (not part of `make ci`) |
| `make synth` | synthesis of the full design with the ASAP7 flow and timing at both corners (outside CI) |
| `make synth UNIT=<module>` | the same for one unit, slice or module |
| `make pnr UNIT=<unit>` | one unit or slice through the whole flow to a routed design, checked by `scripts/pnr_report.sh` (outside CI) |
| `make gate-sim` | `dir_stretch_latency` on the netlist of `make synth` in Verilator with the ASAP7 cell models (outside CI) |
| `make gate-reset` | the netlist of `make synth` in Icarus from unknown state through reset, every control output checked (outside CI) |
| `make mutants` | every row of `dv/mutants/mutants.tsv` on a copy of the tree, with the equivalence proofs of the rows that have one |
| `make formal` | the SymbiYosys proofs under `formal/` and their simulation benches (not part of `make ci`) |
| `make -f syn/syn.mk synth` | synthesis of the full design with the ASAP7 flow and timing at both corners |
| `make -f syn/syn.mk pnr` | the whole flow to a routed design (not run yet) |

`JOBS` sets the parallel runs and Verilator threads (4 by default) and `SEED`
the seed of every run (1 by default). Tests start from random register
contents (`+verilator+rand+reset+2`) with assertions enabled. A test listed in
`dv/known_failures.txt` still runs and is reported, but does not fail
`make test`.

## Results

Every figure below was measured by the make target named with it. The
requirements' targets are given as they stand.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Stretch latency, own and siblings | 2 and 3 cycles | 2 and 3 cycles, also in the commit cycle | `make test` (`dir_stretch_latency`, `unit-droop_agent`) |
| Estimate against the floating-point model | 0.25% of full scale | 0.049% of full scale at the top level, 0.0043 W of 16 W in the unit bench | `make test` (`closed_main_path`, `unit-estimator`) |
| Share against the weighted max-min model | 1% | 0.024% at the top level, within 1.32 LSB in 10,000 unit allocations | `make test` (`closed_main_path`, `unit-allocator`) |
| Allocator cycles | under 200 | 172 | `make unit-allocator` |
| Issue-rate invariant, all 32 cores waking and a short idle | rise at most the step | held in every window | `make test` (`closed_wake_all`) |
| Package power settling after a PL1 step | within 2% in 20 intervals | not met, see known issues | `make test` (`closed_limit_step`) |
| Rail over its current limit | at most 2 samples | 11 consecutive samples, see known issues | `make test` (`closed_rail_limit`) |
| Lint, default and macro builds | clean | clean, three reasoned waivers in `rtl/lint/verilator.vlt` | `make lint` |
| Latches, loops, undriven and multiply driven nets | none | none | `make elab` |
| Formal proofs | every proof decided | 5 of 5 proved by k-induction (commit, divider, hold, pstate, sequencer) | `make formal` |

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

### Full design

`make synth` has not produced figures for the present RTL. A synthesis of
main was stopped after 1 hour 47 minutes in the technology mapping of the
allocator, on a machine shared with other builds, and no later run fitted.
The last figures are from the RTL as it stood before the last two changes to
the limit controller's package loops and before the estimator change below:

| Figure | Value |
|---|---|
| Cells | 824,771 |
| Area | 106,064 um2, of which the activity estimator is 45,800 um2 |
| Worst setup slack over the slow and fast scenes | +320.3 ps |
| Worst hold slack over the slow and fast scenes | -48.9 ps, before clock tree and hold repair |

### Units

Figures from synthesis alone, in um2 and ps. The estimator modules were
synthesized one by one, before and after the change described in the
estimator section of `doc/interface.rst`. A module alone has every port
budgeted as a unit port, so a path from a port of a submodule that is fed by a
flop inside its unit shows less slack here than it has in the unit.

| Unit, slice or module | Cells | Area | WC setup | WC hold | BC setup | BC hold | Make target |
|---|---|---|---|---|---|---|---|
| `hrt_estimator_mac`, before (one per cluster) | 14,848 | 1,756.6 | -140.6 | -48.9 | +609.0 | -40.0 | `make synth UNIT=hrt_estimator_mac` on the RTL before the change |
| `hrt_estimator_mac`, after | 8,980 | 1,015.4 | +11.0 | -48.9 | +678.2 | -40.0 | `make synth UNIT=hrt_estimator_mac` |
| `hrt_estimator_post` (one for the die, new) | 9,190 | 1,060.4 | -266.9 | +8.5 | +542.4 | -25.8 | `make synth UNIT=hrt_estimator_post` |
| `hrt_estimator_counters` (one per cluster, moved out of the estimator) | 16,067 | 2,270.3 | +226.4 | -34.0 | +772.3 | -32.9 | `make synth UNIT=hrt_estimator_counters` |
| `hrt_estimator_scale` (one per cluster, unchanged) | 7,415 | 916.3 | +56.0 | -24.5 | +697.2 | -29.7 | `make synth UNIT=hrt_estimator_scale` |
| `hrt_estimator_leakage` (one for the die, unchanged) | 19,359 | 2,277.5 | -36.3 | -39.3 | +661.2 | -35.4 | `make synth UNIT=hrt_estimator_leakage` |
| `hrt_estimator_cluster_slice` (counters, scale and MAC of one cluster) | 32,636 | 4,220.7 | +60.5 | -48.9 | +695.7 | -40.0 | `make synth UNIT=hrt_estimator_cluster_slice` |
| `hrt_droop_agent` (one of 32) | 1,104 | 148.9 | +473.5 | -48.9 | +752.7 | -40.0 | `make synth UNIT=hrt_droop_agent` |

Hold slack before the clock tree is built is mostly negative, because the
20 ps minimum input delay meets 50 ps of uncertainty and ideal clocks. The
-266.9 ps of `hrt_estimator_post` runs from `dynamic_valid_i` through the
cluster select into the full-rate multiply, and the -36.3 ps of
`hrt_estimator_leakage` from `gain_i` through the cluster select into the
calibration multiply. In the estimator both inputs come straight from flops,
not from ports at 40 percent of the period.

The change saves 8 x 741.2 um2 in the MACs and adds 1,060.4 um2 once, which
takes about 4,870 um2 off the estimator's 45,800 um2, and the leakage staging
copy (32 x 20 flops) goes too. The estimator as a whole and the other units
were not synthesized alone in this work, so their cells and slack are not
given here. Those of the full design wait for `make synth`.

The units and slices of layout are these. A unit above 40,000 cells is laid
out as its slice, and the slice wrappers are in `syn/slices`.

| Unit | Instances | Laid out as | Cells of the layout run |
|---|---|---|---|
| `hrt_droop_agent` | 32 | one agent | 1,104 |
| `hrt_activity_estimator` | 1 | `hrt_estimator_cluster_slice` (one of eight), `hrt_estimator_post`, `hrt_estimator_leakage` | 32,636, 9,190, 19,359 |
| `hrt_sequencer`, `hrt_config`, `hrt_calibration`, `hrt_limit_controller`, `hrt_thermal_limiter`, `hrt_allocator`, `hrt_actuator`, `hrt_ramp_limiter`, `hrt_monitor` | 1 each | not run | not synthesized alone |

### Layout

Every run is checked by `scripts/pnr_report.sh`, which fails on a missing
report or section, an unparsed line, an unrouted net, a router DRC count above
zero or a negative slack in either scene.

| Run | Cells | Area | Setup WNS / TNS, WC and BC | Hold WNS / TNS, WC and BC | DRC | Unrouted nets | Wall time | Peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|
| `make pnr UNIT=hrt_droop_agent`, first attempt | 1,104 after synthesis | 183 um2 placed, die 69.66 um square (4 percent used, set by 3,907 port bits) | none found by the clock-tree repair | 114 endpoints failing | not reached | not reached | 1,808 s to the stop | 455 MB | stopped in clock tree synthesis: hold repair inserted 426 buffers and hit the flow's buffer limit (RSZ-0060) |
| `make pnr UNIT=hrt_droop_agent`, second attempt | 1,470 after layout | 178.8 um2 | WC +319.6 / 0, BC +739.4 / 0 | WC +57.5 / 0, BC -4.5 / -20.3 | 0 | 0 | 2,707 s | 2,544 MB | fails: negative hold slack at BC |

The first attempt budgeted the unit ports against the ideal clock, so the
clock insertion delay of the unit's own tree showed as a hold violation at
every input. The SDC now takes the unit budgets from the clock pin of one of
the unit's flops, which stands for the neighbouring unit's flop on the same
balanced tree, and hold is repaired to zero slack rather than 20 ps. With
both, the second attempt routed with no DRC violation and no unrouted net,
but misses hold at BC by 4.5 ps. The failing paths are the registered
outputs (`stretch_q` to the stretch bit of `rsp_o`, -4.48 ps, and `fault_q` to
the fault bit, -3.81 ps), where the 20 ps output hold of the budget exceeds
the flop's clock-to-output time. It is listed as failing after two attempts.

## Known issues

Failing tests, missed targets and features not yet built, each with its
reason. The failing tests are also listed in `dv/known_failures.txt`.

- `closed_limit_step`: package power does not settle within 2% of a stepped
  PL1 limit within 20 intervals, so the settling and overshoot targets are
  missed. The loops were changed twice (package integrators clamped at their
  limits, and upward integration allowed below the measured power while the
  step withholds increases); the figures of the last run are in the test log.
- `closed_rail_limit`: rail 0 stays over its current limit for 11 consecutive
  samples against the target of 2. Not yet diagnosed.
- `closed_virus_neighbor`, `closed_hotspot_escalation`,
  `closed_rail_min_commit`, `closed_blame_mix`: rewritten or new with the
  shared-resource order (hotspot steps by excess up to the guard levels,
  escalation with GUARD_BREAK, demand cap above the guaranteed portion, commit
  code RAIL_MIN). None has a complete run yet. The second trip stage and the
  trip escalation still raise every core of a rail.
- The commit check result now comes in w + 8 (seven stages for RAIL_MIN), and
  `dir_commit` still expects w + 5.
- `closed_counter_wrap`: `CORE_ISSUED` differs from the plant by 5 counts
  after the commit to a 65,535-cycle interval. Not yet diagnosed whether the
  testbench's boundary mirror or the design is off.
- `dir_commit`: `INTERVAL_COUNT` reads 1 where the test expects 0 in its
  boundary cycle 512. The test's cycle numbering and the first boundary differ
  by one cycle, and it is not settled which side is off.
- `dir_emergency_windows`: core 15 is still at level 15 five intervals after
  an emergency pulse. The ramp limiter trims the grants to the step in fixed
  core order, so after every core was raised the cut falls on the same high
  indices each interval and those cores wait until the lower ones reach their
  targets. The trim order should rotate with the round-robin pointer.
- `dir_irq_log`: runs into the 200,000-cycle watchdog. Not yet diagnosed.
- `dir_reset_mid_traffic`: core 0 throttle reads 8 when sampled 0.2 ns after
  `rst_ni` falls while its sibling core 2 holds a droop, where the
  specification asks for 15 from the asynchronous assertion of reset. The
  sample is off the clock edges, so the output is at fault, not the test.
- The commit model covers rejection codes 1 to 10. Code 11 (RAIL_MIN) is not
  modelled yet.
- No legal configuration makes the watchdog fire, so the abort path is tested
  only in the configuration unit bench.
- Not built: the allocator budget-sum proof (one allocation is too deep for
  the solver), and the commit proof reaches only 10 cycles, which no accepted
  commit completes in. Coverage collection is not set up yet.
- `make synth` has no figures for the present RTL. The synthesis of main was
  stopped after 1 hour 47 minutes in the technology mapping of the allocator,
  so the full design's cells, area and slack per unit, and its netlist, are
  missing. The figures in the synthesis section are from older RTL, and only
  the estimator modules, the estimator cluster slice and the droop agent were
  synthesized alone.
- Not run: `make gate-sim` and `make gate-reset`, because no netlist of the
  full design was produced. Their scripts have not been exercised on a
  netlist, so neither check has a result.
- `make pnr UNIT=hrt_droop_agent` fails after two attempts. The first
  stopped in clock tree synthesis after 426 hold buffers hit the flow's
  buffer limit. The second routed with 0 DRC violations and 0 unrouted nets
  but has BC hold slack of -4.5 ps (TNS -20.3 ps). No other unit or slice was
  laid out, so no other unit has a routing, DRC or routed timing figure.
- Every unit takes the whole configuration struct, so unit dies are set by
  their port count (3,907 port bits and a 69.66 um die at 4 percent use for
  the droop agent), and the wires from the pins are long.
- Synthesized alone under the unit budget, `hrt_estimator_post` misses setup
  at WC by 266.9 ps (from `dynamic_valid_i` into the full-rate multiply) and
  `hrt_estimator_leakage` by 36.3 ps (from `gain_i` into the calibration
  multiply). In the estimator both inputs are flops. A layout of either as a
  slice needs its cluster select registered first, which costs stage E one
  cycle each.
- Stage E now takes 85 cycles against `WC_ESTIMATE` = 90, up from 78, because
  the eight clusters share one full-rate stage.
- Not built: the formal proofs of the allocator budget sum, of the ramp
  limiter's grant bound and of the monitor register port's read latency.
  Each of these runs as an assertion in simulation only. Coverage collection
  is not set up yet.
- Not run: `make -f syn/syn.mk pnr` and the gate-level check. Setup timing
  is met after synthesis only. At 824,771 cells the block is far above the
  40,000 cells that route whole, so layout has to run at reduced sizes or
  unit by unit, which is not set up yet. The activity estimator's counters
  and staging registers are most of the area.
- The unit benches were written by the designers of their units, so they are
  not independent of the RTL in the way the top-level tests are.
- Mutant m11 (flush value of the estimator's walk counter) survives and has
  no proof, so `make mutants`, and with it `make ci`, fails. m25 and m26 are
  waived. See the mutants section.
- The eqy proofs of m12, m15 and m24 run inside `make mutants` and took 15,
  9.5 and 19 minutes here under a load average near 30. `make mutants` was
  not timed over the whole table, with `--jobs 2` or `--jobs 8`.
- `make formal` stops a proof after 600 s. The commit proof took 148 s on a
  lightly loaded machine and 451 s under a load average near 27. The whole
  `make formal JOBS=2` passed in 1,958 s under that load, far above the
  10-minute aim, and was not timed on an idle machine.

## Mutants

`scripts/mutants_draw.py` drew 30 one-line faults once, half in control and
half in datapath lines, and wrote them with the test that must catch each to
`dv/mutants/mutants.tsv`. Two actuator rows (m04, m05) left the table when a
later change moved their lines, and a second draw added m31 and m32 in their
place. These are deliberate test bugs, applied only to a
copy of the tree by `scripts/mutants_run.py`, never to the product. A build
error or a wall-clock time-out is never counted as a kill.

| Unit | Rows | Killed | Proved equivalent with eqy | Waived | Open |
|---|---|---|---|---|---|
| droop agent | 2 | 2 | 0 | 0 | 0 |
| actuator | 3 | 3 | 0 | 0 | 0 |
| configuration | 4 | 3 | 1 (m07) | 0 | 0 |
| sequencer | 1 | 1 | 0 | 0 | 0 |
| limit controller | 2 | 2 | 0 | 0 | 0 |
| monitor | 3 | 3 | 0 | 0 | 0 |
| activity estimator | 4 | 2 | 1 (m12) | 0 | 1 (m11) |
| calibration | 2 | 1 | 1 (m15) | 0 | 0 |
| thermal limiter | 2 | 2 | 0 | 0 | 0 |
| allocator | 4 | 3 | 1 (m24) | 0 | 0 |
| ramp limiter | 3 | 1 | 0 | 2 (m25, m26) | 0 |

The killed counts of m01 to m10 come from `make mutants` rows run with
`scripts/mutants_run.py --jobs 2` on this tree, which also ran the m07 proof
inside the runner. The run of the remaining rows did not finish before this
revision, so for m13 to m32 the counts are those of the previous full run,
and m20's kill and the m12, m15 and m24 proofs were each run on their own
(`scripts/mutants_run.py -i m20`, and eqy on a mutated copy).

`make ci` runs every row through `make mutants`. The runner finds each row's
line by its old text, so lines moved by other changes are still found, and a
row whose text is gone or that does not build fails the run until it leaves
the table. A row marked equivalent has its eqy proof run on every copy, and
its test still runs.

m20 sits in the abort branch of the thermal limiter. It leaves the stage in
an unused state encoding for one cycle after an abort, so a start in the
next cycle, which is what follows an abort in the boundary cycle, is lost.
The thermal bench now starts stage E right after an abort and again in the
cycle of a done. The rows m12, m15 and m24 change the reset value of a
register that is loaded before any qualified read, and eqy proves each
equivalent from reset. m25 and m26 are of the same kind in the ramp limiter,
where the load and the first read are 33 and about 50 cycles apart. eqy's
induction would have to run that deep over the whole limiter, so both are
waived with that reason in the table. m11 is of the same kind in the activity
estimator, but eqy did not finish partitioning the flattened estimator in 15
minutes, so the row stays open and `make mutants` fails on it.
