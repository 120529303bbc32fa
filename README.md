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
  after the port and the siblings one cycle later, with hysteresis, a hold of
  8 to 255 cycles, threshold 1 on a 4-sample moving minimum for the droop
  throttle, and out-of-range and stuck sensor faults with a safe level.
- Actuator: most-restrictive combine of the slow level, droop, fault, trip and
  emergency levels, slow levels lowered only by staggered grants carried in
  issue slots and converted at each core's P-state, the budget-to-level search
  of stage X at the present P-state with the per-slot figure for held and
  filled cores, guard levels, available-slot counting over unstretched
  cycles, a
  P-state policy whose step up is compensated in the cycle it is issued (and
  withheld at level 15), and the handshake with a timeout.
- Activity estimator: 32 x 16 windowed event counters, one MAC pipeline per
  cluster for the standardized linear model, one shared full-rate stage, one
  bilinear leakage interpolator, three fill bands per window (under, held,
  filled) over the unstretched available slots, a remembered demand rate that
  an under window rewrites and a filled window steps with the ramp, a
  per-slot dynamic figure from a second divider lane per cluster, and a
  demand that counts the slots the non-budget levels leave at the firmware
  P-state (`PSTATE_TARGET`), in 87 cycles.
- Calibration of a gain and an offset per rail against regulator energy, with
  bounded steps, learning the gain from two load levels and skipping the
  windows after a load change (`CAL_SETTLE`).
- Limit controller: rail power per sample, PL1 and PL2 averages, dropout
  handling, and package loops that feed the target forward with a bounded PI
  trim on short-window power. One rail guard per rail predicts the regulator
  current with a second-order model driven by the cores' live activity and
  corrected by every sample. In one evaluation it raises as many flagged
  cores as the predicted excess needs, ranked by live excess in power at the
  rail's nominal voltage, trips once per excursion on a measured sample over
  the limit, escalates on the model's forecast alone, the cores above their
  guaranteed portions first, and holds its trip levels while the last sample
  is over the limit. Every rail register, the live-load event weights
  included, resets to a nominal rail of the die. The guard is split into the
  model, the ranking and trip, and the rail loop.
- Thermal limiter: sensor capture with validity and staleness, hotspot
  maximum, a PI loop per hotspot with the same shared-resource order, and the
  critical limit to the emergency path.
- Allocator: weighted max-min shares with floors and caps by bisection, scaled
  minimums, a proportional split through reciprocals from a radix-4 divider,
  and a per-rail cut above the guaranteed portions, in 172 cycles at most.
- Ramp limiter: decreases to target, reclaim of under cores and a boundary
  clamp of every core to the level that leaves the usage plus the headroom
  below the filled band, slack charged against the step in issue slots,
  round-robin grants to filled cores per partition with a rotating second
  pass and trim, droop blame over the rail by power-weighted activity, and
  allowance penalties.
- Configuration: APB4 slave, shadow, active and window sets, a sequential
  commit check (one shared multiplier, result 54 cycles after the write,
  rejection codes 1 to 11, a step bound that counts the fill band) whose
  commit waits for the first boundary after it passes, and lock bits. Sequencer with per-stage watchdogs.
- Monitor: timestamped 128-entry event log in RAM, 120 64-bit counters in RAM
  updated once per interval, write-one-to-clear interrupts.

## Running the checks

Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible, SymbiYosys
with bitwuzla and yices, eqy and Python 3 must be on the path, and
`FLOW_HOME` must point at the OpenROAD flow (the lint of the macro build reads
the ASAP7 RAM blackbox from there). The Verilator builds go through ccache
when it is installed, and `.ci/run` installs it. Everything is built under
`build/`. The test command is `make ci`, which `.ci/run` calls.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `elab`, `coverage` (which runs `test`), `formal` and `mutants` (at nice 10, from the end of the tests) side by side, then each log and each target's time |
| `make lint` | Verilator `-Wall` and slang on `rtl/hrt_pmc.f`, with and without `HRT_ASAP7_MACROS`, and the configuration port check of `scripts/config_ports.py` |
| `make elab` | Yosys reads the design and fails on any latch, logic loop, undriven or multiply driven net |
| `make test` | the top-level build alone, then every unit bench under `dv/unit/` and every top-level test, ending with `N passed, N failed` |
| `make coverage` | `make test`, then line, branch and cover-point coverage against the targets |
| `make formal` | the SymbiYosys proofs under `formal/`, two at a time, and their simulation benches |
| `make mutants` | every row of `dv/mutants/mutants.tsv` on a copy of the tree |
| `make unit-<name>` | one unit bench, for example `make unit-droop_agent` |
| `make top TEST=<name>` | one top-level test on the common binary |
| `make test-seeds SEEDS="2 3"` | every top-level test on more seeds from one build |
| `make synth [UNIT=<module>]` | synthesis of the full design, or of one unit or slice, with timing at both corners (outside CI) |
| `make output-hold` | the hold repair of the chip outputs and the timing report on the last full synthesis, which `make synth` of the full design runs last (outside CI) |
| `make pnr UNIT=<unit>` | one unit or slice through the flow to a routed design, checked by `scripts/pnr_report.sh` (outside CI) |
| `make gate-sim`, `make gate-reset` | the netlist of `make synth` with its output hold buffers in Verilator on `dir_gate_smoke`, and in Icarus from unknown state through reset (outside CI) |
| `make gate-equiv`, `make gate-build` | the proof of the cell rewrite the gate-level checks use, and the Verilator build of one unit of a netlist (outside CI) |

`JOBS` sets the parallel runs and Verilator threads (4 by default), `SEED`
the seed of every run (1 by default) and `COVERAGE=0` builds the tests
without coverage. Tests start from random register contents
(`+verilator+rand+reset+2`) with assertions enabled. A test listed in
`dv/known_failures.txt` still runs and is reported, but does not fail
`make test`.

The test plan, the reference model and the figures of every seed are in
`doc/verification.rst`. Synthesis, layout and gate-level figures are in
`doc/implementation.rst`.

## Results

Every figure below was measured by the make target named with it, on seed 1,
on the tree of this revision. The requirements' targets are given as they
stand. Seeds 2 and 3 are in `doc/verification.rst`.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Stretch latency, own and siblings | 2 and 3 cycles | 2 and 3 cycles, also in the commit cycle | `make test` (`dir_stretch_latency`, `unit-droop_agent`) |
| Stretch outputs against the droop agent model | equal every cycle | equal in every top-level test | `make test` (droop scoreboard) |
| Estimate against the floating-point model | 0.25% of full scale | 0.0370% of full scale | `make test` (`closed_main_path`) |
| Share against the weighted max-min model | 1% | 0.0261%, and 0.0203% with a floor, a cap and lambda binding in one allocation | `make test` (`closed_main_path`, `closed_share_clamps`) |
| Allocator cycles | under 200 | 172 | `make unit-allocator` |
| Issue-rate invariant, all 32 cores waking | rise at most the step | held in every window, largest rise 82.9 sixteenths against 128 | `make test` (`closed_wake_all`) |
| Package power after a PL1 step down and up | within 2% in 20 intervals, overshoot at most 5% | settled in 6 and 7 intervals, overshoot 0.85% and 1.65% (110 W to 77 W and back) | `make test` (`closed_limit_step`) |
| Package power after a load step up and down | within 2% in 20 intervals, overshoot at most 5% | step up settled in 10 intervals with 2.57% overshoot, step down in 9 with 1.77% in the coverage build, and the step down settled in 11, 9 and 10 intervals on seeds 1 to 3 without coverage (passes, still listed, see known issues) | `make test`, `make test-seeds SEEDS="2 3" COVERAGE=0` (`closed_load_step`) |
| Package power while a rail loop binds after a load step | within 2% in 20 intervals, short-window overshoot at most 5% | settled in 14 intervals at 80.25 W, short-window overshoot 4.89% of the final power counted from where it first comes within 2% of it at or after window 3, no sample over the limit | `make test` (`closed_rail_setpoint`) |
| Core at 82 of its 128 slots, budget stepped to 90% of its power | within one level step under the budget within 20 intervals, no oscillation | not set up in the coverage build (core 0 filled in 2 of 4 baseline windows); without coverage it settles only at interval 24, between levels 11 and 12 (fails, see known issues) | `make test`, `make top TEST=closed_rate_budget_step COVERAGE=0` |
| Demand of a core below its slots under a thermal level, as the allocation sees it | within 1% of the reference model | 0.1016%, bit-exact to the rule (a cut by the level's slots alone differs by 16.6%) | `make test` (`closed_rate_thermal`) |
| Allocation with a rail cut over a core at 2.07 of 3 slots, demand held 10 intervals | within 1% of the reference model in each interval, no alternation | 0.247% largest error, but two alternations of partition 2 (largest swing 1.89%) in the coverage build, one without coverage (fails, see known issues) | `make test` (`closed_rate_rail_cut`) |
| Core at 2.07 of 3 slots held by its cap, 10 intervals of constant demand | allocation within 1% of the model, package within 2%, at tolerances of 1/16, 1/8 and 1/4 | allocation within 0.145% and package within 0.30% at 1/16, but core 0 stays held at level 9 under a budget for level 4 (fails, see known issues) | `make test` (`closed_held_core`) |
| All 32 cores wake after two and six idle intervals, PL2 binding | within 2% in 20 intervals, overshoot at most 5% | settled in 10 and 12 intervals, overshoot 5.04% and 4.75% (fails after two idle intervals, see known issues) | `make test` (`closed_wake_idle`) |
| Two cores of equal work, one known low, one stretched 262 cycles, one grown under a rail cut | within one level of each other within FILL_RUNS + 10 intervals | within one level after 3, 2 and 14 intervals, seeds 1 to 3 | `make test` (`closed_rate_growth`) |
| Issue-rate invariant through an idle interval, a 50% dip and random one-interval dips | rise at most the step | held in every window of 55 | `make test` (`closed_dip_invariant`) |
| Issue-rate invariant at the minimum step, 32 cores at 87% stepping to full | rise at most the step | largest rise 48.2 of 128 at headroom 1 and 27.0 of 96 at headroom 0 | `make test` (`closed_min_step`) |
| Core at 1.0 issue a cycle at `RAMP_HEADROOM` 0, 20 intervals | never filled | filled in 7 of 20 windows (fails, see known issues) | `make test` (`closed_headroom_zero`) |
| Step bound of the commit check with the fill band | code 8 at one below the bound, accepted at it, also for a change of the tolerance alone | 34 commits, 16 accepted and 18 rejected as the specification gives | `make test` (`dir_step_bound`, `unit-config`) |
| Rail over its current limit, programmed rail model | at most 2 consecutive samples | 0 samples over on every rail with a virus, a load step, an integer-to-vector mix step, repeated trips, all eight cores stepping in one cycle (measured peak 58.5 A against 60 A) and a flagged virus doubling its energy per instruction (39.0 A against 40 A); the trip in every stage window fails its timing check (see known issues) | `make test` (`closed_rail_limit`, `_step`, `_mix`, `_repeat`, `_sync_step`, `_mix_neighbor`, `dir_rail_trip_stages`) |
| Rail over its current limit, every rail register at reset | at most 2 consecutive samples | 0 samples over 125 A with eight virus cores (measured peak 120.5 A), 0 after eight cores step from the integer to the vector mix at a constant issue rate (peak 118.5 A), 0 with a virus beside a neighbour (peak 122.6 A) | `make test` (`closed_rail_reset_values`, `closed_rail_reset_mix`, `closed_rail_reset_neighbor`) |
| Rail model programmed with a third of the plant's load gain, virus step | reported; neighbour at or above its minimum, trip levels held while a sample is over, no escalation without a forecast over the limit | 5 consecutive samples over 40 A, measured peak 42.3 A, neighbour at 8.43 W against 8 W, no escalation without a forecast over the limit | `make top TEST=closed_rail_wrong_model COVERAGE=0` |
| Trip order after a commit of a new nominal voltage | raises in the new order of live excess | 3 of 3 trips raise the core that leads at each voltage (0.55 V and 1.9 V) | `make test` (`dir_rail_trip_voltage`) |
| A virus never pushes another partition below its minimum, on a shared rail and hotspot | delivered power at or above the minimum | 8.16 W against 8 W with rail and hotspot binding together in 30 of 30 windows, 8.60 W at reset values of every rail register, and 8.53 W against 8 W after the virus doubled its energy per instruction | `make top COVERAGE=0` (`closed_virus_neighbor`, `closed_rail_reset_neighbor`, `closed_rail_mix_neighbor`) |
| Calibration gain of every rail | within 0.0625 of the plant's gain | worst gain error 0.0214, worst offset error 0.24 W (seed 1, build without coverage, with windows of no estimated load skipped) | `make top-build COVERAGE=0`, `scripts/run_top.sh` (`closed_calibration`) |
| Every core back at its target after an emergency | the specification's release bound (15 intervals) | 8 to 10 intervals for a pulse in every stage window | `make test` (`dir_emergency_windows`) |
| P-state step up adds no issue slots | compensating level from the first cycle of the request, none at level 15, a grant in the acknowledge cycle applied | 28 of 28 step ups exact in each test, 28 of 28 acknowledge-cycle levels exact against the grant of the band, level and target stage R read (20 grants applied), 15 of 15 levels exact and no request at level 15 | `make test` (`closed_pstate_ack_grant`, `closed_pstate_grant_after_up`, `closed_pstate_up_levels`) |
| A core that steps down alone in a capped partition, cores 0 to 3 at 6 W | identical cores end with comparable service, a step leaves the core's share where it was | all four end at P-state 4 issuing 215 to 233 instructions an interval, budgets within 0.50% of the model's split, no core left at P-state 7; 8 windows after 9 scored steps move the core's part of the share by more than the bound against its siblings, largest 27.6% (fails, see known issues) | `make top TEST=closed_pstate_split COVERAGE=0` (`closed_pstate_split`) |
| Package power after a change of instruction mix at 3 a cycle | within 2% in 20 intervals, short-window overshoot at most 5% from the third interval, once within 2% of the limit | settled after 10, 9 and 9 intervals on seeds 1 to 3, short-window overshoot 5.21%, 6.21% and 6.02%, no rail sample over its limit (fails on overshoot, see known issues) | `make top TEST=closed_mix_step COVERAGE=0 SEED=<n>` (`closed_mix_step`) |
| The same change with the P-state policy at reset | as above | settled after 27, 20 and 27 intervals on seeds 1 to 3, short-window overshoot 5.30%, 6.20% and 6.01% (fails, see known issues) | `make top TEST=closed_mix_step_pstate COVERAGE=0 SEED=<n>` (`closed_mix_step_pstate`) |
| Every core starting from idle on the vector mix at 3 a cycle, P-state policy at reset | within 2% in 20 intervals, short-window overshoot at most 5% | settled after 30 or more, 29 and 29 intervals on seeds 1 to 3, short-window overshoot 17.94%, 17.95% and 18.88% (fails, see known issues) | `make top TEST=closed_mix_start COVERAGE=0 SEED=<n>` (`closed_mix_start`) |
| Package power after the reverse change, vector to standard mix at 3 a cycle | within 2% in 20 intervals, short-window overshoot at most 5% | settled after 13, 15 and 12 intervals on seeds 1 to 3, short-window overshoot 6.46%, 5.56% and 5.70% counted from the step, largest PL1_BUDGET rise 11.45 W against 12.5 W on seed 1, no rail sample over its limit (fails on overshoot, see known issues) | `make top TEST=closed_mix_step_down COVERAGE=0 SEED=<n>` (`closed_mix_step_down`) |
| Package power after the idle cores of four partitions step to the vector mix at 3 a cycle, 90 W | within 2% in 20 intervals, short-window overshoot at most 5% | settled after 26 intervals, short-window overshoot 10.49% counted from the step, largest PL1_BUDGET rise 3.02 W, no rail sample over its limit (seed 1, build without coverage; fails, see known issues) | `make top TEST=closed_part_step COVERAGE=0` (`closed_part_step`) |
| P-state policy against the stage X model | every request predicted | 7 steps down and 7 up per core, 37 boundaries predicted per core, timeout interrupt after 302 cycles | `make test` (`closed_pstate`) |
| Commit applied at the first boundary after its check | the specification's 54-cycle check | 3 applied, 54 deferred and 57 rejected over every offset from 0 to 56 cycles | `make test` (`dir_commit_deferral`) |
| Commit check size | a tenth of the parallel check (50,158 cells) | 6,634 cells, 840.4 um2 (13.2%) | `make synth UNIT=hrt_config_check` |
| Event counters at their largest count at a boundary | count for count | 196,605 counts in two 65,535-cycle windows | `make test` (`closed_counter_wrap`) |
| Log entries dropped in one cycle | every drop counted | 11 of 11 with four droop sources firing together for six rounds, 18 of 18 and 48 of 48 with a full log | `make test` (`dir_mon_log_drops`) |
| Partition stretch counters | every stretched cycle of the core's blamed partition, up to the read slot | exact at each of three updates, equal to the stretched cycles at the ports | `make test` (`dir_mon_stretch_part`) |
| Droop charges at 16 a cycle | every charge in counter 104 + p and the penalty history | 256 of 256 in a 16-cycle burst and 128 of 128 in an 8-cycle burst, a cut started at `BLAME_COUNT` and not one charge below it | `make test` (`dir_droop_charge_burst`) |
| Droop charges counted on either side of a boundary | a count in a t0 cycle judged against the window of the new interval | 8 of 8 cases as the Penalties rule gives them (cuts, `irq_o` cycle, IRQ_STATUS, the penalized bit and EV_DROOP_PENALTY entries), counts in T - 1, T and T + 3 with windows of one and two intervals | `make test` (`dir_blame_boundary`), `make unit-ramp` (`charge_at_boundary`) |
| Monitor read latency | the specification's bound | `COUNTER_LO` 3 to 4 wait states, `LOG_DATA_LO` 3, errors 2 | `make test` (`dir_mon_read_walk`, `dir_mon_errors`), `make formal` |
| Critical reading to the emergency level | 3 cycles | 3 cycles | `make test` (`closed_thermal`) |
| Line and branch coverage of the RTL | 90% each | 97.9% of lines and 98.3% of branches, without the coverage of the twelve failing tests, which write none | `make coverage` |
| Cover points | every one hit | 18 of 19; `cover_rail_trip_in_limits` is waived in `dv/coverage/exclusions.txt`, because its only test, `dir_rail_trip_stages`, fails before its limits window (see known issues) | `make coverage` |
| Formal proofs | every proof decided | 8 of 8 proved by k-induction in 434 s of `.ci/run` (allocator budget sum at depth 4 at 8 cores, 4 partitions, 2 rails and a 4-bit power, commit at depth 2, divider 8, hold 24, monitor 4, P-state 4, ramp 1, sequencer 6) | `make formal` |
| Mutants | every row killed, proved or waived (at most two) | 30 rows: 25 killed, 3 proved equivalent (m12, m15, m24), 2 waived (m25, m26), in 2,015 s from the start of `.ci/run` | `make mutants` |
| Lint, default and macro builds | clean | clean, three reasoned waivers in `rtl/lint/verilator.vlt`; no configuration input of the 157 in 33 modules under an unused-signal waiver, and `hrt_cfg_t` taken whole only inside the configuration unit | `make lint` |
| Latches, loops, undriven and multiply driven nets | none, and no warning | none, and no warning | `make elab` |
| Setup slack of the full design at 2,222 ps, synthesis | no negative slack at WC and BC | WC +40.5 ps, BC +1,007.5 ps, 1,164,069 cells and 147,665.6 um2 on commit 2cbad58, whose RTL is the RTL of this revision (register-to-register hold is repaired only in layout) | `make synth` |
| Hold of the chip outputs against a minimum output delay of -20 ps, synthesis | no negative slack at WC and BC | WC +87.6 ps, BC +10.4 ps over 323 output endpoints with ideal clocks, after 497 hold buffers on the netlist of 2cbad58 | `make output-hold`, the last step of `make synth` |
| One top-level test on the full netlist | pass | `dir_gate_smoke` passes on the netlist of 8799348, whose RTL differs from this revision's in the leakage selects of the estimator post block, the droop blame and the package loops (31 min 52 s, 10.1 GB at its peak); not run on the netlists of b0bbd2f, 4c3f7d8 and 2cbad58 | `make gate-sim GATE_MEMORY_GB=16 JOBS=2` |
| Control outputs after reset from unknown state, full netlist | every throttle, stretch, P-state request, PREADY, PSLVERR and `irq` known | all known in each of the 64 cycles after the release, netlist of 2cbad58 with its output hold buffers (100,593 reset flops), build 94 s at 10,701 MB and run 113 s | `make gate-reset GATE_MEMORY_GB=11` |
| `.ci/run` wall time | about half an hour | 33 min 34 s from a clean clone of 1b02344 with an empty HOME: lint 58 s, elab 40 s, coverage 1,368 s (248 passed, 12 failed, all listed), formal 434 s, mutants 2,015 s from the start. That run failed one check, because the coverage exclusion of the PI block's default arm still named the arm's old line. 876152d moves it, and the coverage check of that commit on the same coverage files passes; the whole `.ci/run` was not repeated on it. Later commits change only documents | `.ci/run` |

## Known issues

Failing tests, missed targets and features not yet built, one line each with
its reason. The failing tests are also listed in `dv/known_failures.txt`, so
they run and are reported but do not fail `make test`.

Control loops and guarantees:

- `closed_load_step` passes on seeds 1 to 3 without coverage, settling after the load step down in 11, 9 and 10 intervals (`make test-seeds SEEDS="2 3" COVERAGE=0`), and stays listed because its cause is not mended. A light core clamped into the held band keeps a remembered rate below its issue rate, is cut into the filled band by stage X and then steps its rate, so its demand can swing between windows.
- `closed_wake_idle` fails: overshoot 5.04% after two idle intervals (`make test`), and 5.09% and 13.75% for a light partition stepping to full without coverage (`make top TEST=closed_wake_idle COVERAGE=0`), from the held-band swing of light cores and a PL2 trim that integrates while the per-core rate limit, which does not set `withheld_o`, holds the rise back.
- `closed_held_core` fails at a tolerance of 1/16: core 0 stays held at level 9 under a budget for level 4 (`make top TEST=closed_held_core COVERAGE=0`), because a cut core at 95% fill is below the filled threshold 1 - 1/32 and held cores get no grant.
- `closed_rate_budget_step` fails: without coverage core 0's level turns back 13 times after settling in phase 2, between levels one step apart (`make top TEST=closed_rate_budget_step COVERAGE=0`), where the case asks for no oscillation.
- `closed_headroom_zero` fails: a core at 1.0 issue a cycle and `RAMP_HEADROOM` 0 reads filled in 7 of 20 windows (`make test`), because its held windows keep a remembered rate below its issue rate, so its budget cuts it into the filled band.
- `closed_pstate_split` fails its step check: scored against the siblings that hold their P-state, 8 windows after 9 scored steps move a core's part of its partition's share by more than the bound, largest 27.6%, first core 0 from P-state 1 to 2 in window 12 (`make top TEST=closed_pstate_split COVERAGE=0`), because the per-slot figure of a held or filled core scales the part of the model's dynamic figure that does not follow the issued slots (0.25 W at zero counts with the testbench's coefficients) by 128N/A, so a step down from p at a fixed level raises the core's demand by 1/(7 - p) of that part, 3% to 7% here.
- `closed_blame_mix` fails without coverage: core 0 issues 771 instructions in the last integer window and 729 in the first vector window, 5.4% against the test's 5% premise (`make top TEST=closed_blame_mix COVERAGE=0`), while the blame checks pass (one charge to the switching partition, none to the steady one). It passes in the coverage build of `make test`.
- `closed_mix_step` fails its overshoot check: after every core moves from the standard to the vector mix at 3 a cycle under 100 W, package power settles after 10, 9 and 9 intervals on seeds 1 to 3, but the short-window average, counted from where it first comes within 2% of the limit in window 4, peaks 5.21%, 6.21% and 6.02% over it in window 6 (`make top TEST=closed_mix_step COVERAGE=0 SEED=<n>`), the second lobe of the network's ring after stage X cuts a draw of about 195 W to the budget at one boundary.
- `closed_rail_setpoint` fails on seed 3: short-window overshoot 5.89% of the final 80.27 W against 5%, counted from 3 cycles into window 3, where the average first comes within 2% of it, settled in 19 intervals (`make top TEST=closed_rail_setpoint COVERAGE=0 SEED=3`), because rail 0 draws 44.1 to 45.2 W in windows 33 to 39 while its budget falls from 40.1 to 36.7 W. Seed 1 gives 4.64%.
- `dir_rail_trip_order` fails on seed 2: in its first trip the virus core 6 is not surely ahead of core 3 at every latency (5137 to 5694 against 4850 to 5391) (`make test-seeds SEEDS="2 3" COVERAGE=0`), a premise of the test's stimulus, while the trip's own checks pass; seeds 1 and 3 pass.
- `closed_rate_thermal` fails its premise on seed 1 without coverage: core 0 reads filled in 5 of 10 windows (`make top TEST=closed_rate_thermal COVERAGE=0`), while its demand is within 0.098% of the model; it passes in the coverage build of `make test` and on seeds 2 and 3.
- The package trim keeps its value through a change of instruction mix, so where the plant gain differs by mix the trim has to learn the new gain at ki = 1/4 (worked out from runs of `closed_mix_step`).
- `closed_mix_step_down` fails its overshoot check: after every core moves from the vector to the standard mix at 3 a cycle under 100 W, package power falls to 43.4 W and settles after 13, 15 and 12 intervals on seeds 1 to 3, but comes back to 107.3 W in window 9 while PL1_BUDGET falls from 95.7 to 92.9 W, a short-window peak of 6.46%, 5.56% and 5.70% counted from the step (`make top TEST=closed_mix_step_down COVERAGE=0 SEED=<n>`). The cores come back through the ramp limiter, and the cause of the excess over the budget is not worked out.
- `closed_part_step` fails: after the idle cores of partitions 0 to 3 move to the vector mix at 3 a cycle beside partitions 4 to 7 under 90 W, package power reaches 102.8 W in the first window after the step while PL1_BUDGET lies between 77.9 and 80.1 W, a short-window peak 10.49% over the limit before any interval loop has acted, and then rises to 93.6 W at a budget of 85.5 W and settles only after 26 intervals (`make top TEST=closed_part_step COVERAGE=0`), because the woken cores keep raising their draw for several intervals after the budget stops rising.
- `closed_mix_start` fails: every core starts on the vector mix at 3 a cycle at the boundary that applies PL1 = PL2 = 100 W with the P-state policy at reset, the budget reaches 100 W in window 6 on the slew of the ceiling, and the plant then draws 117.5 to 122.7 W, a short-window overshoot of 17.94%, 17.95% and 18.88%, settling after 30 or more, 29 and 29 intervals on seeds 1 to 3 (`make top TEST=closed_mix_start COVERAGE=0 SEED=<n>`), because the testbench's estimator of the nominal die reads 0.73 of the plant plus 11.6 W, a gain of about 1.2 at that load, which the trim learns only at ki = 1/4 once the budget stops rising.
- `closed_mix_step_pstate` fails: the mix step of `closed_mix_step` with the P-state policy at reset settles after 27, 20 and 27 intervals on seeds 1 to 3 with overshoots of 5.30%, 6.20% and 6.01% (`make top TEST=closed_mix_step_pstate COVERAGE=0 SEED=<n>`), because each step of the policy (every core to P-state 1 in window 6 and to 2 in window 10) moves the load to a point where the estimator's error differs, so power swings between 84.5 and 107.4 W while the trim relearns the gain.
- The trims take the calibration's move of the prediction at each rail's load level, so a gain step whose compensation holds the rail's total still moves the split between its cores, and the step of a sequence aborted between stages C and L is lost (by the rule, not measured).
- The package trims skip every update in which the short-window average moved by more than a sixteenth of the target, so a load that moves that much in every interval holds them, and at the turning point of a ring of the network the average can move less than that while its error is still large, which lets one update through (by the rule, not measured).
- The short-window overshoot of a step at a constant issue rate counts from the first sample within 2% of the limit, which can come as the average falls through the band, so the rebound after it is counted, and a fall of more than the band in one sample would start the count at a later crossing (by the rule of the Targets of the specification).
- `penalized_o` stays high in the t0 cycle that ends a cut, while a cut reached in that cycle already pulses `penalty_o` (by design, in the specification).
- `closed_rate_rail_cut` fails: partition 2's allocation alternates twice, largest swing 1.89%, with allocations within 0.25% of the model (`make test`), so the swing is in the demands.
- `dir_rail_trip_stages` fails: the boundary clamp raises core 6 of the aimed rail in cycle 5665 before the trip planned at 5760 (`make test`), so `cover_rail_trip_in_limits` keeps its waiver.
- A stretched core issues at half clock while its stretched cycles add no available slots, so a long stretch can read filled and step the rate (worked out from the rule, not measured).
- At a tolerance shift of 0 no window is under, and at 1 only an idle core with an odd available count is, so stage R reclaims almost nothing there (worked out from the band rule, `make unit-ramp`).
- A core that never has an under window after reset keeps the remembered rate of 128.0, so its demand is its per-slot figure at the slots of its non-budget level (by the rule, seen in `closed_rate_rail_cut`).
- A held window keeps the remembered rate even when the core issued more than it, which causes the `closed_wake_idle` and `closed_headroom_zero` failures and keeps `closed_load_step` listed; raising the rate to the issue rate in a held window is not built, because it changes the rule of the specification.
- A core that issues few of its slots is cut only by levels 13 to 15 while it is under, so a proportional cut can give it target level 15 and then a P-state step down (by the rule).
- `RATE_SCALE` rounded down by one LSB reads every issue rate up to 1.2% low near 65,535 cycles (worked out from the register format, `make unit-estimator` checks the rule with the programmed scale).
- A first-stage rail trip counts a raised core's whole live excess as removed, up to one level's power too much for a core below its slots (by design, in the specification).
- The hotspot loop works in levels, so the first raises of a core below its slots cool nothing and the loop integrates through them (by design).
- After a change of the rail current limit late in its frame, one rail guard evaluation raises only the first candidate (`make unit-rail_guard`), because the limit is read in phases 24 and 25.
- With a small `RAIL_RISE` (8 W) the rail budgets can hold each other down through the package sum. The rail tests use 24 W, so no test of this revision measures it.
- `closed_rail_wrong_model` passes but a third of the plant's load gain leaves 5 consecutive samples over 40 A, peak 42.3 A (`make top TEST=closed_rail_wrong_model COVERAGE=0`), because only the sample trip answers a model that misses the load.
- A neighbour's share follows the lower of its minimum and its demand, so it fell to 7.88 W against 8 W in 1 of 30 windows of `closed_virus_neighbor` while its delivered power stayed at 8.26 W or above (`make top-build COVERAGE=0`, then `scripts/run_top.sh`).
- The calibration gain from two load levels is a chord of a load-dependent plant gain, worst gain error 0.0214 against 0.0625 (`closed_calibration`, `scripts/run_top.sh`).
- With `CAL_SETTLE` above 0, a load that changes by an eighth or more every window leaves no window to learn from, so the gain and offset hold (by design).
- Once the long-window average reaches PL1 the target returns to PL2 only a sixteenth below PL1 (by design of the hold).
- Stage X dithers each core's budget by up to 31/32 of a level step, so one core may draw that much above its budget; the guard search has no dither (by design).
- At full demand the grants tend to alternate between nearly the step and nearly nothing, because stage R counts the last boundary's grants as slack (worked out in the release bound of the specification).
- While a P-state step up is pending the core runs at its compensating level, about 1/(9 - p) fewer slots, so that no slot is gained without a grant (by design).
- After a step up, grants stop at the old target converted to the new P-state until the next stage X, so a release can take one more interval (8 to 10 against 15 in `dir_emergency_windows`, `make test`).
- A core tripped by its rail guard gets no grant at the next boundary, and that hold does not set `withheld_o` (by design).
- Droop blame compares the last complete 64-cycle span with the one before, so a droop up to 63 cycles after an activity step can be charged to another core of the rail.
- The commit check is 6,634 cells (`make synth UNIT=hrt_config_check`), 13.2% of the 50,158-cell parallel check against the tenth aimed at, because it stores eight per-core partition shares.

Testbench and simulator:

- Planted fault 2 of the stage X search survives `closed_hotspot_order`, which has no flagged core, and is killed by `dir_rail_trip_stages` and `dir_rail_trip_order` (seed 1, `make top-build COVERAGE=0` of a copy).
- Trip levels reach no port or register, so `closed_rail_wrong_model` sees them only through throttles above the droop level, and an early release shows only if a grant lowers the level under it.
- `closed_rail_wrong_model` takes every evaluation in the `LOG_WAIT_MAX` span before an EV_RAIL_GUARD entry as a possible source, so an escalation beside a forecast over the limit is not caught.
- `closed_rail_setpoint` tells a model trip from a sample trip with a testbench copy of the rail model, because no port or register shows the source of a trip.
- The band of a core reaches no port or register, so the top-level tests work it out from issued counts and available slots seen at the ports, and the grant from the fall of the output level.
- The testbench marks a core's remembered rate unknown when a floor, an emergency or a P-state request could hide its grant, which skips the demand checks of about 14% of core-windows in `closed_main_path`.
- The issued-count check takes a window's step from the set active when the window closes, so a commit that lowers `RAMP_STEP` mid-ramp is checked one window early.
- The issued-count check allows 96 issues (3 a core) for the plant's credit bucket, which holds 4 a core, so the check's tolerance is one issue a core short of the plant's bucket.
- `dir_commit_deferral` has not been run against a five-cycle commit check, so its power to fail on one is argued, not shown.
- Verilator 5.052 can miss a fall of `rst_ni` made by a blocking assignment in a process that a falling edge resumed, so the reset tests drop `rst_ni` away from the edges.
- The first rising clock edge of a top-level run is not checked by any assertion, because the simulator applies an asynchronous reset only on an edge.
- On a rail that the rail budget cuts, the allocation check bounds each core budget only from above; the rail cut is not modelled.
- `dir_blame_boundary` expects the `penalty_o` pulse in the cycle after the count that cuts and `irq_o` two cycles after the pulse, as `dir_irq_log` sees them, because the specification states neither cycle for this source. It does not cover a `BLAME_INTERVALS` changed by a commit at the boundary, `PENALTY_INTERVALS` above 1 or a history saturated at 15 (the unit case `charge_at_boundary` covers the second).
- The unit benches were written by the designers of their units, so they are not independent of the RTL as the top-level tests are.
- The unit benches are built without `-Wall`, so an unconnected pin goes unreported in them.

Verification:

- The allocator budget sum is proved only at 8 cores, 4 partitions, 2 rails and a 4-bit power, with the search and divider lanes cut to their contracts; the 32-core case is argued.
- The ramp proof covers the stage R trim; the boundary trim and the band reclaim check (`a_band_level`) are checked in simulation only.
- Mutants m25 and m26 are waived (equivalent by reading, deeper than eqy's induction reaches over the ramp limiter).
- Verilator 5.052 emits no coverage counter for an `if` arm whose body is a function `return`, so those arms of the monitor log are excluded.
- `scripts/config_ports.py` checks a port only when its type is a configuration type or its parent connects it straight to a configuration path.

Synthesis, layout and gate-level checks (details in `doc/implementation.rst`):

- The release of the synchronized reset to the 100,593 reset flops is timed by no run (`make synth` runs without recovery and removal checks, the full design does not enter `make pnr`, and a unit's `rst_ni` is a false path), so the integrator must build and time the reset tree within the budget in `doc/implementation.rst` (between about 107 ps and 2,126 ps after the launching edge at WC, from the ASAP7 library's removal and recovery times).
- The rail loop and the hotspot slice were not laid out again after `hrt_pi_loop` gained its shift input, which they tie to zero; their synthesis gives the same cell counts as before (`make synth UNIT=hrt_rail_loop`, `UNIT=hrt_thermal_hotspot_slice`), and the hotspot slice's area differs by 1.6 um2.
- The "Figures by seed" table of `doc/verification.rst` comes from an earlier revision; `scripts/run_seeds.sh` on this revision's build gave 64 passed and 13 failed on each of seeds 1 to 3, every failure one of the known issues here, and the table was not rewritten from it.
- `make pnr` passes for the package block (WC setup +48.9 ps, BC hold +13.9 ps) on 3a74a01 and the calibration rail (+27.2 ps, +13.7 ps) on 2cbad58, for the droop blame (+57.6 ps, +6.9 ps) on 4c3f7d8 and the ramp reclaim block (+97.8 ps, +10.0 ps) on d546185, all of the RTL of this revision, for the monitor (WC setup +105.9 ps, BC hold +11.3 ps) on the RTL of this revision, for the commit check, the grant block and the P-state slice on RTL this revision does not touch, for the actuator slots block and search on 3a3cef7, the allocator bank on 6ef4c22, the estimator's counter slice and MAC and scale slice on a306c82, the estimator post block (WC setup +284.9 ps, BC hold +15.0 ps) and thermal hotspot slice (+500.2 ps, +12.6 ps) on aec044a and the thermal levels block (+288.9 ps, +8.8 ps) on 9d67d63, all of the RTL of this revision, and for the rail model, rail rank and rail loop on earlier commits of unchanged RTL; table in `doc/implementation.rst`.
- `make pnr UNIT=hrt_config_active_slice` has no routed result. One repair pass of BUFx2 gives each of its 5,121 outputs only about 31 ps of the up to 65 ps of hold delay they need, and with the ASAP7 hold buffers the hold repair meets the 20 ps margin at global route, but detailed routing needs about 17 GB free and has not been run to its end (runs in `doc/implementation.rst`).
- Not laid out: the allocator's reduced slice, the actuator levels block, the configuration port and shadow slice and the ramp clamp block, because each run takes 30 to 150 minutes and 5 to 17 GB beside the test builds.
- The estimator cluster slice is 41,308 cells on the fill-band RTL (`make synth UNIT=hrt_estimator_cluster_slice`), above the 40,000-cell layout limit, so it is laid out as `hrt_estimator_counter_slice` and `hrt_estimator_mac_slice`.
- The output hold of the chip is met by buffer chains that `make output-hold` adds between the last driver and each output port (497 `BUFx2` on 169 of the 323 output bits of the netlist of 4c3f7d8), so a layout of the full design must keep those chains out of its buffer removal and resizing; nothing in the flow marks them yet.
- A unit's outputs are held against the clock pin of the first flop of its netlist, the reference pin of `syn/constraint.sdc`, so where the clock tree reaches that flop late every output of the unit needs more hold delay (38.5 ps more at BC in `make pnr UNIT=hrt_config_active_slice`).
- The allocator is laid out only at 8 cores, 4 partitions and 2 rails (`hrt_allocator_reduced_slice`, 38,241 cells, WC +480.2 ps at `make synth`), the only smaller size its lanes accept; the full size is timed by the full synthesis only.
- `make pnr UNIT=hrt_droop_agent` passes only with a 20 ps hold margin (BC hold +8.8 ps on 721b043), because global-route parasitics overstate short nets by up to 11 ps.

