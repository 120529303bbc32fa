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
| `make ci` | `lint`, `elab`, `test` and `mutants-ci`, the mutant rows of the units with no open survivor |
| `make lint` | Verilator `-Wall` and slang on `rtl/hrt_pmc.f`, with and without `HRT_ASAP7_MACROS` |
| `make elab` | Yosys reads the design and fails on any latch, logic loop, undriven or multiply driven net |
| `make test` | every unit bench under `dv/unit/` and every top-level test, ending with `N passed, N failed` |
| `make unit-<name>` | one unit bench, for example `make unit-droop_agent` |
| `make top TEST=<name>` | one top-level test on the common binary |
| `make mutants` | every row of `dv/mutants/mutants.tsv` on a copy of the tree |
| `make formal` | the SymbiYosys proofs under `formal/` (not part of `make ci`) |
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

`make -f syn/syn.mk synth` synthesized the full design at a 2,222 ps clock
(450 MHz) from the RTL as it stood before the last two changes to the limit
controller's package loops:

| Figure | Value |
|---|---|
| Cells | 824,771 |
| Area | 106,064 um2, of which the activity estimator is 45,800 um2 |
| Worst setup slack over the slow and fast scenes | +320.3 ps |
| Worst hold slack over the slow and fast scenes | -48.9 ps, before clock tree and hold repair |

Recovery and removal checks are left out before placement, because the reset
tree is not buffered yet. No layout has been run.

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
- `closed_virus_neighbor`: the neighbour's share falls to 4.9 W against its
  18 W minimum while a virus shares its rail and hotspot. Not yet diagnosed
  whether its demand is capped by the hotspot or trip levels.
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
- Not run: `make -f syn/syn.mk pnr` and the gate-level check. Setup timing
  is met after synthesis only. At 824,771 cells the block is far above the
  40,000 cells that route whole, so layout has to run at reduced sizes or
  unit by unit, which is not set up yet. The activity estimator's counters
  and staging registers are most of the area.
- The unit benches were written by the designers of their units, so they are
  not independent of the RTL in the way the top-level tests are.
- Seven mutant survivors are open (m11, m12, m15, m20, m24, m25, m26), so the
  rows of the estimator, calibration, thermal limiter, allocator and ramp
  limiter do not run in `make ci` yet. See the mutants section.

## Mutants

`scripts/mutants_draw.py` drew 30 one-line faults once, half in control and
half in datapath lines, and wrote them with the test that must catch each to
`dv/mutants/mutants.tsv`. Two actuator rows (m04, m05) left the table when a
later change moved their lines, and a second draw added m31 and m32 in their
place. These are deliberate test bugs, applied only to a
copy of the tree by `scripts/mutants_run.py`, never to the product. A build
error or a wall-clock time-out is never counted as a kill.

| Unit | Rows | Killed | Survived | In `make ci` |
|---|---|---|---|---|
| droop agent | 2 | 2 | 0 | yes |
| actuator | 3 | 3 | 0 | yes |
| configuration | 4 | 3 | 1, proved equivalent with eqy (`dv/mutants/m07.eqy`) | yes |
| sequencer | 1 | 1 | 0 | yes |
| limit controller | 2 | 2 | 0 | yes |
| monitor | 3 | 3 | 0 | yes |
| activity estimator | 4 | 2 | 2 (m11, m12) | no |
| calibration | 2 | 1 | 1 (m15) | no |
| thermal limiter | 2 | 1 | 1 (m20) | no |
| allocator | 4 | 3 | 1 (m24) | no |
| ramp limiter | 3 | 1 | 2 (m25, m26) | no |

The figures come from `make mutants`. Six of the open survivors change the
reset or flush value of a register that is loaded before any qualified read.
They are expected to be equivalent but are not proved yet. m20 is a real gap
in the thermal bench, which has no start in the cycle right after a done. The
units with open survivors keep their rows out of `make ci` until each
survivor is killed by a new test or proved equivalent, and none is waived.
