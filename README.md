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
  of stage X at the present P-state, guard levels, available-slot counting, a
  P-state policy whose step up is compensated in the cycle it is issued (and
  withheld at level 15), and the handshake with a timeout.
- Activity estimator: 32 x 16 windowed event counters, one MAC pipeline per
  cluster for the standardized linear model, one shared full-rate stage, one
  bilinear leakage interpolator, and full-rate demand capped by the
  non-budget levels.
- Calibration of a gain and an offset per rail against regulator energy, with
  bounded steps, learning the gain from two load levels and skipping the
  windows after a load change (`CAL_SETTLE`).
- Limit controller: rail power per sample, PL1 and PL2 averages, dropout
  handling, and package loops that feed the target forward with a bounded PI
  trim on short-window power. One rail guard per rail predicts the regulator
  current with a second-order model driven by the cores' live activity and
  corrected by every sample. In one evaluation it raises as many flagged
  cores as the predicted excess needs, ranked by live excess, trips once per
  excursion on a measured sample over the limit, and escalates the cores
  above their guaranteed portions first. The rail registers reset to a
  nominal rail of the die.
- Thermal limiter: sensor capture with validity and staleness, hotspot
  maximum, a PI loop per hotspot with the same shared-resource order, and the
  critical limit to the emergency path.
- Allocator: weighted max-min shares with floors and caps by bisection, scaled
  minimums, a proportional split through reciprocals from a radix-4 divider,
  and a per-rail cut above the guaranteed portions, in 172 cycles at most.
- Ramp limiter: decreases to target, reclaim, slack charged against the step
  in issue slots, round-robin grants per partition with a rotating second
  pass and trim, the boundary clamp, droop blame over the rail by
  power-weighted activity, and allowance penalties.
- Configuration: APB4 slave, shadow, active and window sets, a sequential
  commit check (one shared multiplier, result 54 cycles after the write,
  rejection codes 1 to 11) whose commit waits for the first boundary after it
  passes, and lock bits. Sequencer with per-stage watchdogs.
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
| `make ci` | `lint`, `elab`, `coverage` (which runs `test`), `formal` and `mutants` side by side, then each log and each target's time |
| `make lint` | Verilator `-Wall` and slang on `rtl/hrt_pmc.f`, with and without `HRT_ASAP7_MACROS` |
| `make elab` | Yosys reads the design and fails on any latch, logic loop, undriven or multiply driven net |
| `make test` | every unit bench under `dv/unit/` and every top-level test, ending with `N passed, N failed` |
| `make coverage` | `make test`, then line, branch and cover-point coverage against the targets |
| `make formal` | the SymbiYosys proofs under `formal/`, two at a time, and their simulation benches |
| `make mutants` | every row of `dv/mutants/mutants.tsv` on a copy of the tree |
| `make unit-<name>` | one unit bench, for example `make unit-droop_agent` |
| `make top TEST=<name>` | one top-level test on the common binary |
| `make test-seeds SEEDS="2 3"` | every top-level test on more seeds from one build |
| `make synth [UNIT=<module>]` | synthesis of the full design, or of one unit or slice, with timing at both corners (outside CI) |
| `make pnr UNIT=<unit>` | one unit or slice through the flow to a routed design, checked by `scripts/pnr_report.sh` (outside CI) |
| `make gate-sim`, `make gate-reset` | the netlist of `make synth` in Verilator on `dir_gate_smoke`, and in Icarus from unknown state through reset (outside CI) |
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
| Estimate against the floating-point model | 0.25% of full scale | 0.0384% of full scale | `make test` (`closed_main_path`) |
| Share against the weighted max-min model | 1% | 0.0260%, and 0.0198% with a floor, a cap and lambda binding in one allocation | `make test` (`closed_main_path`, `closed_share_clamps`) |
| Allocator cycles | under 200 | 172 | `make unit-allocator` |
| Issue-rate invariant, all 32 cores waking | rise at most the step | held in every window, largest rise 110.8 sixteenths | `make test` (`closed_wake_all`) |
| Package power after a PL1 step down and up | within 2% in 20 intervals, overshoot at most 5% | settled in 6 and 7 intervals, overshoot 1.25% and 1.65% (110 W to 77 W and back) | `make test` (`closed_limit_step`) |
| Package power after a load step up and down | within 2% in 20 intervals, overshoot at most 5% | settled in 5 and 9 intervals, overshoot 2.19% and 1.78% | `make test` (`closed_load_step`) |
| Package power while a rail loop binds after a load step | within 2% in 20 intervals | settled in 30 intervals (fails, see known issues) | `make test` (`closed_rail_setpoint`) |
| Rail over its current limit, programmed rail model | at most 2 consecutive samples | 0 samples over on every rail with a virus, a load step, an integer-to-vector mix step, repeated trips, all eight cores stepping in one cycle (measured peak 56.5 A against 60 A), a flagged virus doubling its energy per instruction (38.0 A against 40 A) and a trip in every stage window | `make test` (`closed_rail_limit`, `_step`, `_mix`, `_repeat`, `_sync_step`, `_mix_neighbor`, `dir_rail_trip_stages`) |
| Rail over its current limit, every rail register at reset | at most 2 consecutive samples | 7 consecutive samples over 125 A, peak 145.4 A (fails, see known issues) | `make test` (`closed_rail_reset_values`) |
| A virus never pushes another partition below its minimum, on a shared rail and hotspot | delivered power at or above the minimum | 8.98 W against 8 W with rail and hotspot binding in 30 of 30 windows, and 9.00 W against 8 W after the virus doubled its energy per instruction | `make test` (`closed_virus_neighbor`, `closed_rail_mix_neighbor`) |
| Calibration gain of every rail | within 0.0625 of the plant's gain | worst gain error 0.0206, worst offset error 0.54 W | `make test` (`closed_calibration`) |
| Every core back at its target after an emergency | the specification's release bound (15 intervals) | 8 to 10 intervals for a pulse in every stage window | `make test` (`dir_emergency_windows`) |
| P-state step up adds no issue slots | compensating level from the first cycle of the request, none at level 15, a grant in the acknowledge cycle applied | 28 of 28 step ups exact, 21 acknowledge-cycle grants applied, 15 of 15 levels exact and no request at level 15 | `make test` (`closed_pstate_ack_grant`, `closed_pstate_grant_after_up`, `closed_pstate_up_levels`) |
| P-state policy against the stage X model | every request predicted | 7 steps down and 7 up per core, 37 boundaries predicted per core, timeout interrupt after 302 cycles | `make test` (`closed_pstate`) |
| Commit applied at the first boundary after its check | the specification's 54-cycle check | 3 applied, 54 deferred and 57 rejected over every offset from 0 to 56 cycles | `make test` (`dir_commit_deferral`) |
| Commit check size | a tenth of the parallel check (50,158 cells) | 5,689 cells, 691.4 um2 (11.3%), on its first sequential version | `make synth UNIT=hrt_config` |
| Event counters at their largest count at a boundary | count for count | 196,605 counts in two 65,535-cycle windows | `make test` (`closed_counter_wrap`) |
| Monitor read latency | the specification's bound | `COUNTER_LO` 3 to 4 wait states, `LOG_DATA_LO` 3, errors 2 | `make test` (`dir_mon_read_walk`, `dir_mon_errors`), `make formal` |
| Critical reading to the emergency level | 3 cycles | 3 cycles | `make test` (`closed_thermal`) |
| Line and branch coverage of the RTL | 90% each | 98.8% of lines and 98.8% of branches, every unit at 93.3% or above (thermal limiter branches lowest) | `make coverage` |
| Cover points | every one hit | 19 of 19 | `make coverage` |
| Formal proofs | every proof decided | 8 of 8 proved by k-induction (allocator budget sum at depth 4 at 8 cores, 4 partitions, 2 rails and a 4-bit power in 2,228 s in `.ci/run` and 3,203 s alone at a load average near 20, commit at depth 2, divider 8, hold 24, monitor 4, P-state 4, ramp 1, sequencer 6) | `make formal` |
| Mutants | every row killed, proved or waived (at most two) | 30 rows: 25 killed, 3 proved equivalent (m12, m15, m24), 2 waived (m25, m26) | `make mutants` |
| Lint, default and macro builds | clean | clean, three reasoned waivers in `rtl/lint/verilator.vlt` | `make lint` |
| Latches, loops, undriven and multiply driven nets | none, and no warning | none, and no warning | `make elab` |
| Setup slack of the full design at 2,222 ps, synthesis | no negative slack at WC and BC | WC +86.0 ps, BC +1,006.1 ps, 1,020,467 cells and 129,665.4 um2 on commit bbae4f2 (hold is repaired only in layout); the layout fixes made after it were not synthesized as a full design | `make synth` |
| Control outputs after reset from unknown state, full netlist | every throttle, stretch, P-state request, PREADY, PSLVERR and `irq` known | all known in each of the 64 cycles after the release, netlist of 39eb107 | `make gate-reset GATE_MEMORY_GB=11` |
| `.ci/run` wall time | about half an hour | 54 min 39 s for the landing of bbae4f2 on the CI machine. On this revision's tree before its last document-only commits (e92974b), from a clean clone with an empty HOME beside three layouts, 74 min 51 s and passing: lint, elab, coverage (209 passed, the 2 listed failures), formal (8 of 8, allocator 2,228 s) and mutants (25 killed, 3 proved equivalent, 2 waived, among them the moved rows m08, m09, m31 and m35 killed) | `.ci/run` |

## Known issues

Failing tests, missed targets and features not yet built, one line each with
its reason. The failing tests are also listed in `dv/known_failures.txt`, so
they run and are reported but do not fail `make test`.

Control loops and guarantees:

- `closed_rail_reset_values` fails: with every rail register at reset, rail 0 stays over its 125 A limit for 7 consecutive samples (peak 144.4 A, seed 1, commit d09c2e5, `make test-top`). A sample over the setpoint now clamps the rail budget at the setpoint power, so the budget binds in 26 of 30 windows, but the rail draws 90 to 107 W before each trip against budgets of 51 to 77 W, and trips and grants still cycle every 4 to 5 intervals. The estimates the budget is compared with are likely below the plant's power, because the test leaves the calibration at its reset gain of 1.0 against an estimator programmed at 0.7, and a load that changes every window gives the calibration nothing to learn from. The reset model's load gain is that of the standard mix (1.883 W an instruction against about 6.4 W for the virus), so only the sample trip catches each rise. Resetting `RAIL_BUDGET_MAX` and `RAIL_RISE` to the nominal rail (106.26 W and 26.56 W), together with a clamp at the measured power over the setpoint, was tried earlier and left the test at 7 samples.
- `closed_rail_setpoint` fails: after rail 0 steps to 0.89 of its limit with the rail loop binding, package power settles in 30 intervals against 20 (seed 1, commit d09c2e5, `make test-top`; 30, 25 and 30 on seeds 1 to 3 before it). The rail budget falls from 37.8 W to 25.7 W while the rail draws 41 to 42 W, because the cores issue 2.07 of their 3 slots and are not cap-limited, and stage X converts a cut budget to levels as if their power fell with every level from level 0. The first levels leave them more slots than they use, so a budget between about 26 W and the rail power cuts nothing. Once they are slowed they become cap-limited, their demand reads 50 to 54 W, the budget climbs back and releases them, and the package swings between 67 W and 81 W with a period of about 13 intervals. Holding the budget at the setpoint power did not help (25 intervals, commit 19e7e86, `make top`), so the cause lies in the budget-to-level conversion, not in the rail loop.
- With a small `RAIL_RISE` (8 W) the rail budgets can hold each other down through the package sum (seen in earlier rail tests, which now use 24 W).
- The rail guard converts guaranteed portions to current at a fixed 0.85 V rather than at `RAIL_NOMINAL_VOLTAGE`, to avoid a divide, so a firmware change of the nominal voltage does not reach the guard's ranking.
- `closed_virus_neighbor` fails on seed 2 (run as `make test-seeds` runs it): the thermal limit set 2 C under the settled hotspot holds the virus below its rail limit, so the rail and the hotspot bind together in 2 of 30 windows against the 20 the test needs, while the neighbour keeps 8.35 W against its 8 W minimum; seeds 1 and 3 bind in 30 of 30.
- A neighbour's share follows the lower of its minimum and its demand, so it falls below the minimum in a window where its estimated demand reads below it (not seen on this revision, lowest share 8.11 W against 8 W in `closed_virus_neighbor`, `make test`).
- The calibration gain learned from two load levels is a chord of a plant whose gain depends on load (1.384 heavy, 1.414 light on one rail), so it carries that spread (worst gain error 0.0206 against 0.0625, `make test`).
- With `CAL_SETTLE` above 0, a load that changes by an eighth or more in every window leaves no window to learn from, and the gain and offset hold.
- Once the long-window average has reached PL1, the package target returns to PL2 only after the average falls a sixteenth below PL1, by design of the hold.
- Stage X dithers each core's budget by up to 31/32 of a level step, so one core may draw that much above its own budget; the guard-level search has no dither.
- At full demand the ramp limiter's grants tend to alternate between nearly the step and nearly nothing, because stage R counts the grants of the last boundary as slack.
- While a P-state step up is pending the core runs at its compensating level at the old P-state, about 1/(9 - p) fewer slots until the acknowledge, by the rule that no slot is gained without a grant.
- After a step up, grants stop at the old target converted to the new P-state until the next stage X, which can slow a release by one interval (release still 8 to 10 intervals against 15 in `dir_emergency_windows`, `make test`).
- A core tripped by its rail guard gets no grant at the next boundary, so its release starts one window later, and that hold does not set `withheld_o`.
- Droop blame compares the last complete 64-cycle span with the one before it, so a droop up to 63 cycles after an activity step can be charged to another core of the rail.
- The commit check is 5,689 cells (`make synth UNIT=hrt_config`, on its first sequential version), 11.3% of the parallel check against the tenth aimed at, because it stores eight per-core partition shares.

Testbench and simulator:

- Planted fault 2 of the stage X search (guard level stuck at 0, in a copy of the RTL) survives `closed_hotspot_order`, because no core of that test is flagged, so every step is an escalation and no keep level is applied; `dir_rail_trip_stages` and `dir_rail_trip_order` kill it, and faults 1 and 3 are killed by `closed_pstate` (`make top` on a copy of bbae4f2, seed 1).
- `closed_rail_setpoint` separates a model trip from a sample trip with a testbench copy of the rail model within 1% of the limit, because no port or register shows the source of a trip.
- `dir_commit_deferral` has not been run against the earlier five-cycle commit check, so its power to fail there is argued, not shown.
- Verilator 5.052 can miss a fall of `rst_ni` made by a blocking assignment in a process that a falling clock edge resumed, so the reset tests drop `rst_ni` away from the clock edges while `reset_dut` still asserts it right after a falling edge.
- The first rising clock edge of a top-level run is not checked by any assertion, because the simulator applies an asynchronous reset only on an edge.
- On a rail that the captured rail budget cuts, the allocation check bounds each core budget only from above; the rail cut itself is not modelled.
- The unit benches were written by the designers of their units, so they are not independent of the RTL in the way the top-level tests are.
- At a load average near 29, `dir_commit_deferral` and `closed_counter_wrap` went past the former 900 s wall-clock limit of one test (`make test-seeds`); the limit is now 1,800 s.

Verification:

- The allocator budget sum is proved only at 8 cores, 4 partitions, 2 rails and a 4-bit power, with the lambda search and the divider lanes cut to their contracts; the 32-core case is argued from the parameterized one.
- The ramp proof covers the stage R trim, and the trim of the delivered grants at the boundary is checked in simulation only.
- Mutants m25 and m26 are waived (equivalent by reading, deeper than eqy's induction reaches over the ramp limiter).
- `.ci/run` takes about 55 minutes against the half hour it aims at, because the mutant copies run after the tests and the allocator proof alone takes 2,228 to 3,203 s; run beside the tests in an earlier setup, the mutants pushed that proof past its time-out.
- Verilator 5.052 emits no coverage counter for an `if` arm whose body is a function `return`; those arms of the monitor log are excluded and the same arms elsewhere count as unhit.

Synthesis, layout and gate-level checks (details in `doc/implementation.rst`):

- The full design meets setup at synthesis on commit bbae4f2 (WC +86.0 ps, `make synth`), but the RTL changes made after it for layout (actuator search and levels, ramp clamp, configuration port and check, rail guard) were not synthesized as a full design, because one full run takes about two hours on this machine.
- Only `hrt_limit_sample` (2,637 cells, WC +537.8 ps, BC hold +6.7 ps), and, on RTL older than b74b410, `hrt_sequencer`, `hrt_estimator_post`, `hrt_estimator_leakage` and `hrt_allocator_divider_slice` pass `make pnr`; every other unit and slice has synthesis figures only or an unfinished layout, because layouts of 15,000 to 38,000 cells took two to three hours each on this shared machine and the memory left room for two or three at a time. Every part below 40,000 cells meets WC setup at synthesis (`make synth UNIT=`), the tightest being `hrt_calibration_rail` (+90.2 ps) and `hrt_limit_package` (+95.7 ps).
- `make pnr UNIT=hrt_droop_agent` fails BC hold by 0.2 ps on `primed_q[1]` after three attempts, with 0 DRC violations and 0 unrouted nets.
- `make pnr UNIT=hrt_monitor` (bbae4f2, second attempt) meets WC setup after the clock tree (+104.5 ps) and had not finished; `make pnr UNIT=hrt_rail_guard` (bbae4f2) meets WC setup at global route by only +2.8 ps (`activity_i` into `activity_sum_q`) and was in detailed routing; neither has a routed result, and the rail guard's setpoint ceiling came after that run (+196.8 ps WC alone, `make synth UNIT=hrt_rail_guard`, d09c2e5).
- `make pnr UNIT=hrt_actuator_search` (8f8358c, second attempt after the `start_i` fix) meets WC setup at global route (+62.4 ps) and was in detailed routing with no routed result; the first attempt missed WC setup by 21.7 ps at global route.
- `make pnr UNIT=hrt_limit_package` (bbae4f2) meets WC setup at global route by only +0.5 ps (`pl1_shift_i` into `pl1_state_q`), and its router was killed by the kernel in its second pass when the machine ran out of memory.
- `make pnr UNIT=hrt_estimator_cluster_slice` missed WC setup by 12.1 ps at global route on 39eb107; the slice meets WC setup by +234.4 ps at synthesis after the fix (`make synth UNIT=`, bbae4f2) and was not laid out again.
- `hrt_config_shadow` and `hrt_config_active` have no slice wrapper, because their reset set is a parameter built by a function inside `hrt_config_regs`, so they were not synthesized or laid out alone.
- The allocator still has 53,301 cells outside any slice (`make synth`, bbae4f2). Its split into demand, multiply and collection blocks stays out, because the allocator proof does not decide on it: the induction step stalls on regrouping the partition budget sums into the core total, which the proof on main also spends most of its 2,228 to 3,203 s on (`make formal`).
- `make gate-sim` has no result on the full netlist of 39eb107. Its Verilator front end had stalled at 6.6 GB in three runs, and Verilator's inlining of flop instances grows faster than their square on the units, so the flops are now written as always blocks (ae4b036). With them the front end finished in about 18 minutes at 8.5 GB, but the kernel killed it in the C++ compile that `--binary` runs beneath it, because the build needs about 14.6 GB at `JOBS=2` against its 11 GB reservation.
- `make gate-reset GATE_MEMORY_GB=11` on the full netlist of bbae4f2 (1,020,465 cells) has no result: the kernel killed its Icarus compile at 5,878 MB when the machine ran out of memory.
- `make gate-reset GATE_MEMORY_GB=11` passes on the full netlist of 39eb107 (977,791 cells), with its Icarus compile at 9,125 MB, above the default 9 GB cap.
- Each unit now takes only the configuration members and fields it reads (`doc/interface.rst`, configuration struct), which takes the droop agent from 4,063 port bits to 130 and the monitor from 9,440 to 5,403 (`scripts/netlist_ports.sh` on the elaborated hierarchy, the 3,907 and 8,924 quoted before were counted on an older, 3,881-bit struct), but the monitor's die is still set by its pins (5,403 port bits need a core of about 93 um against 89 um for its 3,568 um2 of cells), because it takes every core's estimate (3,808 bits) and the whole window set (1,080 bits, of which it reads 112). The estimator, the ramp limiter and the monitor still take the window set whole behind a lint waiver, since the window set was left as it is. No unit has been laid out again since the split.
