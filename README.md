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
  demand that counts the slots the non-budget levels leave at the present
  P-state, in 87 cycles.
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
| `make ci` | `lint`, `elab`, `coverage` (which runs `test`), `formal` and `mutants` (at nice 10) side by side, then each log and each target's time |
| `make lint` | Verilator `-Wall` and slang on `rtl/hrt_pmc.f`, with and without `HRT_ASAP7_MACROS`, and the configuration port check of `scripts/config_ports.py` |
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
| Estimate against the floating-point model | 0.25% of full scale | 0.0451% of full scale | `make test` (`closed_main_path`) |
| Share against the weighted max-min model | 1% | 0.0256%, and 0.0267% with a floor, a cap and lambda binding in one allocation | `make test` (`closed_main_path`, `closed_share_clamps`) |
| Allocator cycles | under 200 | 172 | `make unit-allocator` |
| Issue-rate invariant, all 32 cores waking | rise at most the step | held in every window, largest rise 92.0 sixteenths | `make test` (`closed_wake_all`) |
| Package power after a PL1 step down and up | within 2% in 20 intervals, overshoot at most 5% | settled in 6 and 7 intervals, overshoot 1.55% and 1.89% (110 W to 77 W and back) | `make test` (`closed_limit_step`) |
| Package power after a load step up and down | within 2% in 20 intervals, overshoot at most 5% | step up settled in 8 intervals with 1.42% overshoot, step down in 9 intervals with 1.42% (90 W limit, cores 0 to 7 in their own partition) | `make top-build`, `scripts/run_top.sh` (`closed_load_step`) |
| Package power while a rail loop binds after a load step | within 2% in 20 intervals, short-window overshoot at most 5% | not settled in the 30 windows after the step, window power between 73.1 and 79.6 W, short-window overshoot 4.21% of the final power, no sample over the limit (fails, see known issues); 5.99% overshoot in a build without coverage | `make top TEST=closed_rail_setpoint` |
| Core at 82 of its 128 slots, budget stepped to 90% of its power | within one level step under the budget within 20 intervals, no oscillation | at 90%, the level alternates between 7 (3.47 to 3.58 W) and 8 (3.22 to 3.34 W) under a 3.67 W budget, with the calibration at its reset gain of 1.0, so the power leaves the 3.32 to 3.68 W band in some windows after interval 20 (fails, see known issues) | `make top-build COVERAGE=0`, `scripts/run_top.sh` |
| Demand of a core below its slots under a thermal level, as the allocation sees it | within 1% of the reference model | 0.0847% (the old rule differs by about 15.8%) | `make test` (`closed_rate_thermal`) |
| Allocation with a rail cut over a core at 2.07 of 3 slots, demand held 10 intervals | within 1% of the reference model in each interval, no alternation | 0.180% largest error, but partition 2's allocation moved down 1.6% and back up 1.1% in consecutive windows, one alternation against the 1% tolerance, with the reference model moving the same way (fails, see known issues); 0.214% and no alternation on ed1e50d | `make test` (`closed_rate_rail_cut`) |
| Rail over its current limit, programmed rail model | at most 2 consecutive samples | 0 samples over on every rail with a virus, a load step, an integer-to-vector mix step, repeated trips, all eight cores stepping in one cycle (measured peak 58.5 A against 60 A) and a flagged virus doubling its energy per instruction (39.0 A against 40 A); the trip in every stage window fails its timing check (see known issues) | `make test` (`closed_rail_limit`, `_step`, `_mix`, `_repeat`, `_sync_step`, `_mix_neighbor`, `dir_rail_trip_stages`) |
| Rail over its current limit, every rail register at reset | at most 2 consecutive samples | 0 samples over 125 A with eight virus cores (measured peak 120.5 A), 0 after eight cores step from the integer to the vector mix at a constant issue rate (peak 118.5 A), 0 with a virus beside a neighbour (peak 122.6 A); 7 consecutive samples over, peak 144.4 A, before the rail registers reset to the nominal die (d09c2e5) | `make test` (`closed_rail_reset_values`, `closed_rail_reset_mix`, `closed_rail_reset_neighbor`) |
| Rail model programmed with a third of the plant's load gain, virus step | reported; neighbour at or above its minimum, trip levels held while a sample is over, no escalation without a forecast over the limit | 5 consecutive samples over 40 A, measured peak 42.3 A, neighbour at 8.43 W against 8 W, no escalation without a forecast over the limit | `make top TEST=closed_rail_wrong_model COVERAGE=0` |
| Trip order after a commit of a new nominal voltage | raises in the new order of live excess | 3 of 3 trips raise the core that leads at each voltage (0.55 V and 1.9 V) | `make test` (`dir_rail_trip_voltage`) |
| A virus never pushes another partition below its minimum, on a shared rail and hotspot | delivered power at or above the minimum | 8.16 W against 8 W with rail and hotspot binding together in 30 of 30 windows, 8.60 W at reset values of every rail register, and 8.53 W against 8 W after the virus doubled its energy per instruction | `make top COVERAGE=0` (`closed_virus_neighbor`, `closed_rail_reset_neighbor`, `closed_rail_mix_neighbor`) |
| Calibration gain of every rail | within 0.0625 of the plant's gain | worst gain error 0.0214, worst offset error 0.24 W (seed 1, build without coverage, with windows of no estimated load skipped) | `make top-build COVERAGE=0`, `scripts/run_top.sh` (`closed_calibration`) |
| Every core back at its target after an emergency | the specification's release bound (15 intervals) | 8 to 10 intervals for a pulse in every stage window | `make test` (`dir_emergency_windows`) |
| P-state step up adds no issue slots | compensating level from the first cycle of the request, none at level 15, a grant in the acknowledge cycle applied | 28 of 28 step ups exact, 21 acknowledge-cycle grants applied, 15 of 15 levels exact and no request at level 15 | `make test` (`closed_pstate_ack_grant`, `closed_pstate_grant_after_up`, `closed_pstate_up_levels`) |
| P-state policy against the stage X model | every request predicted | 7 steps down and 7 up per core, 37 boundaries predicted per core, timeout interrupt after 302 cycles | `make test` (`closed_pstate`) |
| Commit applied at the first boundary after its check | the specification's 54-cycle check | 3 applied, 54 deferred and 57 rejected over every offset from 0 to 56 cycles | `make test` (`dir_commit_deferral`) |
| Commit check size | a tenth of the parallel check (50,158 cells) | 5,689 cells, 691.4 um2 (11.3%), on its first sequential version | `make synth UNIT=hrt_config` |
| Event counters at their largest count at a boundary | count for count | 196,605 counts in two 65,535-cycle windows | `make test` (`closed_counter_wrap`) |
| Monitor read latency | the specification's bound | `COUNTER_LO` 3 to 4 wait states, `LOG_DATA_LO` 3, errors 2 | `make test` (`dir_mon_read_walk`, `dir_mon_errors`), `make formal` |
| Critical reading to the emergency level | 3 cycles | 3 cycles | `make test` (`closed_thermal`) |
| Line and branch coverage of the RTL | 90% each | 98.6% of lines and 98.7% of branches, every unit at 93.3% or above (thermal limiter branches lowest), without the coverage of the four failing tests, which write none (9b2d2a3) | `make coverage` |
| Cover points | every one hit | 18 of 19; `cover_rail_trip_in_limits` is waived in `dv/coverage/exclusions.txt`, because its only test, `dir_rail_trip_stages`, fails before its limits window (see known issues) | `make coverage` |
| Formal proofs | every proof decided | 8 of 8 proved by k-induction (allocator budget sum at depth 4 at 8 cores, 4 partitions, 2 rails and a 4-bit power in 2,196 s in `.ci/run` on 9b2d2a3 beside the full synthesis, commit at depth 2 in 846 s, divider 8, hold 24, monitor 4, P-state 4, ramp 1, sequencer 6) | `make formal` |
| Mutants | every row killed, proved or waived (at most two) | 30 rows: 25 killed, 3 proved equivalent (m12, m15, m24), 2 waived (m25, m26), in 1,838 s beside the tests (9b2d2a3) | `make mutants` |
| Lint, default and macro builds | clean | clean, three reasoned waivers in `rtl/lint/verilator.vlt`; no configuration input of the 137 in 29 modules under an unused-signal waiver, and `hrt_cfg_t` taken whole only inside the configuration unit | `make lint` |
| Latches, loops, undriven and multiply driven nets | none, and no warning | none, and no warning | `make elab` |
| Setup slack of the full design at 2,222 ps, synthesis | no negative slack at WC and BC | WC +37.2 ps, BC +1,026.6 ps, 1,092,131 cells and 138,406.7 um2 on commit 2df73a0, whose RTL is that of this revision (hold is repaired only in layout) | `make synth` |
| Control outputs after reset from unknown state, full netlist | every throttle, stretch, P-state request, PREADY, PSLVERR and `irq` known | all known in each of the 64 cycles after the release, netlist of 39eb107 | `make gate-reset GATE_MEMORY_GB=11` |
| `.ci/run` wall time | about half an hour | 36 min 29 s (2,189 s) from a clean clone of db71089 with an empty HOME, which passed: lint 220 s, elab 478 s, formal 8 of 8 in 2,035 s (allocator 1,940 s), mutants 1,562 s beside the tests, and coverage 2,188 s (220 passed, 4 failed, all listed; lines 98.6%, branches 98.7%, 18 of 19 cover points, 1 waived). Nothing else ran on the machine during the run. The later commits change only documents. No run on an idle machine was made | `.ci/run` |

## Known issues

Failing tests, missed targets and features not yet built, one line each with
its reason. The failing tests are also listed in `dv/known_failures.txt`, so
they run and are reported but do not fail `make test`.

Control loops and guarantees:

- `closed_rail_setpoint` fails: after rail 0 steps to 0.89 of its limit with the rail loop binding, package power swings between about 72 and 80 W with a period of 6 to 9 windows and does not settle within 2% (30 of 30 windows and short-window overshoot 4.21% of the final power on seed 1, `make top TEST=closed_rail_setpoint`; 29, 30 and 29 windows and 5.99%, 6.15% and 7.06% on seeds 1 to 3 in a build without coverage, and 30 windows with 3.90% on seed 1 without coverage once the calibration skipped windows with no estimated load), with no sample over the limit. With the rail loop gains at 0x0100 and 0x0080 the rail budget stays between 36.7 and 40.6 W after the first sample over the setpoint, so the swing comes from the plant the budget drives, not from the loop. In a window in which no core of the rail was cut, the rail's demand reads about 36 W, under the budget, because the calibrated estimate reads about 13% under the 41.5 W the cores draw, so the next allocation does not cut them. Cores held at output level 4 (2.25 slots, of which they issue 1.93 to 2.03) fall inside the 1/8 cap-limited tolerance in some windows and then read the full rate, about 6.9 W against the 5.1 W they draw, so the rail's demand reads 42 to 50 W and the allocator hands those cores budget they do not use. The rail then draws about 41.5 W uncut and 36 to 38 W cut, and no budget holds it at its setpoint of about 40 W (47.2 A). The calibration, whose load moves by an eighth or more between windows, has no level to learn from, and its offset drifted from -0.4 W to +2.9 W over 78 windows. This was read from the calibration and core registers in a diagnostic copy of the test on seed 1, which sampled every second window, before the calibration skipped windows with no estimated load; the diagnosis was not repeated after that change.
- `closed_rate_budget_step` fails, although stage X takes the level the rule gives for its inputs: at level 7 core 0 issues 68 to 70 of its 72 slots, but the candidate power of a level counts every slot the level leaves a cut core, so level 7 reads 3.62 to 3.72 W against a 3.668 W budget at 90%. With the dither the level alternates between 7 (3.47 to 3.58 W) and 8 (3.22 to 3.34 W), and the power leaves the one-step band (floor 3.323 W) in some windows after interval 20 (seed 1, `make top-build COVERAGE=0`, `scripts/run_top.sh`). Seeds 2 and 3 were not run after the calibration fix below; before it, the rail's drifting calibration gain made all three fail.
- A core that issues few of its slots is cut only by levels 13 to 15 under the demand rate, so a proportional cut to about three quarters of its demand in a shared partition gives it target level 15, and the P-state policy lowers it after `PSTATE_DOWN_INTERVALS` such windows. `closed_load_step` therefore puts its light cores in their own partition; with all 32 cores in one partition, core 0 moved to P-state 1 in load-down window 17 (seed 1, `scripts/run_top.sh`). The specification counts the window as high, so this is the specified policy.
- The demand rate is taken from the issued count times `RATE_SCALE`, so a scale that firmware rounds down by one LSB reads every issue rate low by up to 1.2% near 65,535 cycles (0.07% at 4,096). The demand of a core that was not cap-limited does not move, but a cap-limited core that keeps its remembered rate loses that fraction of its dynamic part (worked out from the register format, not measured; `make unit-estimator` checks the rule with the programmed scale).
- A first-stage rail trip counts a raised core's whole live excess as removed, which can overstate the saving by up to one level's power for a core below its slots; the forecast two evaluations later raises more cores if the rail is still over (by design, stated in the specification).
- The hotspot loop works in levels, so for a core that issues fewer slots than a level leaves it, the first raises cool nothing and the loop integrates through them before it reaches a level that cuts.
- The rail guard reads the current limit for the forecast excess in phases 24 and 25 of its frame, so after a change of the limit at a boundary later in the frame, one evaluation raises only the first candidate and the rest follow two evaluations later (`make unit-rail_guard`).
- With a small `RAIL_RISE` (8 W) the rail budgets can hold each other down through the package sum (seen in earlier rail tests, which now use 24 W).
- `closed_rate_rail_cut` fails in `make test` of 9b2d2a3 (seed 1, coverage build): every allocation is within 0.18% of the reference model's, but partition 2, whose cores run at full rate, moves from 37.07 to 36.47 and back to 36.87 W in windows 2 to 4, one alternation against the test's 1% tolerance, and the model's allocation alternates the same way (37.12, 36.53, 36.93 W), so the swing is in the demand estimates the allocation is given, not in the allocation. It passed in the landing run of ed1e50d and in a build without coverage of 9b2d2a3 (`scripts/run_top.sh`). The changes between them that move the estimates are the calibration's skip of windows with no estimated load and the rail loop's reset gains; which one causes the swing was not isolated.
- `dir_rail_trip_stages` fails since the demand-rate rule and the nominal rail reset values came in: core 4 of rail 0 rises to level 11 in cycle 5665, two cycles before the boundary and before the trip the test aims at the calibrate stage (seed 1, `scripts/run_top.sh`). The rise is the ramp limiter's boundary clamp, traced from the actuator and ramp limiter signals in a debug build, and no trip, escalation, stage X or thermal level. A light core whose budget covers its demand now has target level 0, so a window in which it counts as cap-limited brings a grant below its reclaim level, and the next clamp or stage R raises it again; at the test's 0.8 issue rate the reclaim level 11 uses 85% of its slots, inside the 1/8 tolerance in about a quarter of windows. A setup with a reclaim headroom of 2, a rate limit of 5 levels, a tolerance of 1/16 and 20 settling intervals reached 6 of the 7 windows, limits included, but failed on seeds 1 to 3 on a clamp rise to level 10 in a later attempt, so the test is unchanged. Its cover point `cover_rail_trip_in_limits` stays waived in `dv/coverage/exclusions.txt`.
- `closed_rail_wrong_model` passes, but with the load gain a third of the plant's the measured samples stay over the limit for 5 consecutive samples (peak 42.3 A against 40 A, seed 1, `make top TEST=closed_rail_wrong_model COVERAGE=0`; 10 samples and 46.0 A with the earlier rail loop gains in `make test`), because only the once-per-excursion sample trip answers a model that misses the load. This is the measured figure the test reports, not a target it meets.
- A neighbour's share follows the lower of its minimum and its demand, so it falls below the minimum in a window where its estimated demand reads below it (lowest share 7.88 W against 8 W in 1 of 30 windows of `closed_virus_neighbor` in a build without coverage, where its demand read 7.88 W; its delivered power stayed at 8.26 W or above, `scripts/run_top.sh`).
- The calibration gain learned from two load levels is a chord of a plant whose gain depends on load (1.384 heavy, 1.414 light on one rail), so it carries that spread (worst gain error 0.0214 against 0.0625, seed 1, `scripts/run_top.sh` in a build without coverage).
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
- Trip levels reach no port or register, so `closed_rail_wrong_model` sees them only through throttles that rise above the droop level in the cycle a trip shows, and a trip level released too early shows only if a grant lowers the slow level under it before the last sample over the limit (3,936 cycles checked after 17 raises, seed 1, `make top`).
- `closed_rail_wrong_model` takes every evaluation in the `LOG_WAIT_MAX` span before an EV_RAIL_GUARD entry as its possible source, so an escalation next to an evaluation whose forecast was over the limit is not caught.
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
- `.ci/run` took 36 min 29 s on db71089 against the half hour it aims at, on this machine with nothing else running; its critical path is the coverage build and tests (2,188 s), with the proofs (2,035 s) and mutants (1,562 s) beside them. The estimate of about 31 minutes was not reached.
- Verilator 5.052 emits no coverage counter for an `if` arm whose body is a function `return`; those arms of the monitor log are excluded and the same arms elsewhere count as unhit.
- `scripts/config_ports.py` (`make lint`) counts a port as a configuration input only when its type is a configuration type or its parent connects it straight to a configuration path, so a field that reaches a unit through a register, a concatenation or arithmetic is not checked against the unused-signal waivers.
- The unit benches are built without `-Wall`, so a pin left unconnected goes unreported. The merge of the configuration members left `rail_nominal_voltage_i` of the limit controller bench undriven, the only such pin that `verilator --lint-only -Wwarn-PINMISSING` finds over the unit benches and formal harnesses, and the bench now drives it from its configuration as the whole struct did (`make unit-limits` in a build without coverage passes its 10 cases with 581,904 checks on seed 1, before and after).

Synthesis, layout and gate-level checks (details in `doc/implementation.rst`):

- The full netlist of 2df73a0 (1,092,131 cells, WC setup +37.2 ps, `make synth`) has not been through `make gate-sim` or `make gate-reset`, because the layouts held the memory those builds need when it was done.
- Only `hrt_limit_sample` (2,637 cells, WC +537.8 ps, BC hold +6.7 ps), `hrt_droop_agent` (with the 20 ps hold margin, on 721b043), `hrt_allocator_search` and `hrt_actuator_slots` (376657f, both unchanged since) and, on RTL older than b74b410, `hrt_sequencer`, `hrt_estimator_post`, `hrt_estimator_leakage` and `hrt_allocator_divider_slice` pass `make pnr`; every other unit and slice has synthesis figures only or an unfinished layout, because layouts of 15,000 to 38,000 cells took one to three hours each on this shared machine. The estimator blocks, the stage X search and the rail guard blocks changed in this revision and have synthesis figures only on it.
- `make pnr UNIT=hrt_droop_agent` passes with the hold margin raised from 10 to 20 ps (RTL of 721b043: BC hold +8.8 ps, WC setup +295.4 ps, 1,669 cells, 0 DRC, 0 unrouted, 5,220 s, 1,952 MB), because the global-route parasitics overstated the launch flop's output load, so the routed path ran about 11 ps faster than the repair assumed. The margin applies to every unit, and no other unit has been laid out with it yet.
- `make pnr UNIT=hrt_monitor` has no routed result after three attempts. The second (bbae4f2) met WC setup after the clock tree (+104.5 ps) and did not finish; the third (9b149e2, 21,764 cells, with the 20 ps hold margin) failed in the clock tree step, because hold repair found 2,236 endpoints up to 60.4 ps short of the margin on counter and log registers loaded from unit inputs and stopped at the repair's buffer limit after 5,239 buffers, 20.4 ps short. A per-unit margin or a higher buffer limit was not tried. The rail guard is now three blocks (`hrt_rail_model`, `hrt_rail_rank`, `hrt_rail_loop`), which have synthesis figures only. A fourth attempt (4c0aede), with the hold repair's buffer limit raised to 40 percent by `syn/hold_repair.tcl`, repaired hold after the clock tree with 6,065 buffers and reached detailed routing, where it was stopped unfinished.
- `make pnr UNIT=hrt_actuator_search` has no routed result: its second attempt (8f8358c) met WC setup at global route (+62.4 ps) and did not finish, and the search gained the demand-rate multiply stage since (+687.8 ps WC at synthesis, `make synth UNIT=hrt_actuator_search`).
- `make pnr UNIT=hrt_limit_package` (bbae4f2) meets WC setup at global route by only +0.5 ps (`pl1_shift_i` into `pl1_state_q`), and its router was killed by the kernel in its second pass when the machine ran out of memory.
- `make pnr UNIT=hrt_estimator_cluster_slice` missed WC setup by 12.1 ps at global route on 39eb107; the slice meets WC setup by +234.4 ps at synthesis after the fix (`make synth UNIT=`, bbae4f2) and was not laid out again.
- `hrt_config_shadow` and `hrt_config_active` have synthesis figures only. Through their slices they meet setup alone with 29,879 cells and WC +672.1 ps (`make synth UNIT=hrt_config_shadow_slice`) and 22,056 cells and WC +705.0 ps (`make synth UNIT=hrt_config_active_slice`) on 5d6d8e8. Neither slice has been laid out (`make pnr UNIT=`).
- The allocator still has 53,301 cells outside any slice (`make synth`, bbae4f2). Its split into demand, multiply and collection blocks stays out, because the allocator proof does not decide on it: the induction step stalls on regrouping the partition budget sums into the core total, which the proof on main also spends most of its 2,228 to 3,203 s on (`make formal`).
- `make gate-sim` has no result on a full netlist. The build now runs Verilator without `--build` and compiles its output after it ends, so the front end's 8.4 GB is freed before the compilers start (shown on unit netlists with `make gate-build`), but no full netlist of this revision exists, because the full synthesis was not run again.
- `make gate-reset GATE_MEMORY_GB=11` on the full netlist of bbae4f2 (1,020,465 cells) has no result: the kernel killed its Icarus compile at 5,878 MB when the machine ran out of memory.
- `make gate-reset GATE_MEMORY_GB=11` passes on the full netlist of 39eb107 (977,791 cells), with its Icarus compile at 9,125 MB, above the default 9 GB cap.
- No layout has finished since each unit took only the configuration members and window set fields it reads: `hrt_allocator_bank` (WC +395.1 ps at global route) and `hrt_thermal_hotspot_slice` (+458.5 ps) were stopped by the kernel for lack of memory in detailed routing, and `hrt_calibration_rail` (+15.9 ps), `hrt_actuator_pstate_slice` and `hrt_config_active_slice` were stopped to keep memory for `.ci/run` (`make pnr UNIT=`, 18add6b and 9b149e2, table in `doc/implementation.rst`). Every routed figure above was therefore made with the whole configuration struct on every unit. The member split takes the droop agent from 4,063 port bits to 130 and the monitor from 9,440 to 5,403, and taking the window set field by field takes the monitor on to 4,435, the estimator from 9,455 to 9,359 and the ramp limiter from 7,191 to 6,127 (`scripts/netlist_ports.sh` on the hierarchy as Yosys elaborates it, command in `doc/implementation.rst`; the 3,907 quoted before for the droop agent was counted on f8d49a7 with a 3,881-bit struct, and the 8,924 for the monitor on b19452c with a 4,033-bit struct). By the formula of `syn/die_area.sh`, 4,435 port bits need a core of about 76 um against 89 um for the monitor's 3,568 um2 of cells, so its die is now set by its cells and no longer by its pins (worked out from the formula and the cell area of an earlier synthesis, not measured).
