Design review
=============

Before design work, concrete cases were worked through the plan and its budgets
were recomputed. A second reading of the plan against the requirements added the
cases in the second table. Each row gives the failing case, its severity, the
fix now in the design and the test or run that covers it. A row whose test does
not exist yet says so. The known-issues list in the README names the covering
tests that fail today.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A power-virus partition and a neighbour at its minimum on one rail. With
       no rail term in the allocator, the rail floor throttled all eight cores
       alike and held the neighbour near two thirds of its minimum. The
       per-cluster thermal level did the same.
     - high
     - Rail loops produce rail budgets and the allocator cuts an over-budget
       rail from the parts above the guaranteed portions. The trip and the
       hotspot level hit cores above their guaranteed portion first. Demands
       are capped by the non-budget limits.
     - ``closed_virus_neighbor``, allocator unit test (rail cut case)
   * - An emergency pulse in mid-sequence raised every slow level to 15, and the
       ramp result from before the pulse, applied as absolute levels, dropped
       every core from 15 to 2 in one cycle.
     - high
     - Grants are increments, never absolute levels, so a raise since stage R
       read the cap is kept.
     - ``dir_emergency_windows``
   * - Emergency, rail floor and droop throttle released without a grant, and
       reclaimed headroom was not charged, so 32 idle cores waking at once rose
       by 64 to 96 sixteenths against a step of 32.
     - high
     - Every throttling source raises the slow level, so every release is a
       grant. Slack is charged against the step, grants go only to cap-limited
       cores, and the commit check requires a step of at least
       32 x (headroom + 1).
     - ``closed_wake_all``, ``dir_emergency_windows``
   * - A commit from a 4096-cycle to a 512-cycle interval evaluated the long
       window with the short window's coefficients, and a core remapped in the
       same commit was charged to its new partition.
     - high
     - The window set is copied at the boundary before the commit is applied,
       and estimation, calibration, charging and blame use it.
     - ``closed_interval_commit``, ``closed_partition_delete``, configuration
       unit test
   * - The stage budgets summed to 472 cycles, eight water-fill and eight split
       divisions took about 242 cycles, and a boundary could arrive in the
       middle of a sequence with no rule.
     - high
     - Lambda by bisection with parallel multiplies, reciprocals of demand
       beside it, one division per over-budget rail. The worst cases sum to
       about 440 cycles, watchdog limits are commit-checked, and a boundary
       before the end aborts the sequence with no grants.
     - Allocator unit test (worst case), configuration unit test (watchdog
       and boundary aborts), ``dir_watchdog`` (limits at the worst case)
   * - A limit step from 50 to 100, held to +5 per interval by the ramp step,
       wound the PI integrator up to 187 and overshot by 35%.
     - high
     - The ramp limiter reports increases withheld by the step, and no loop
       integrates upward in such an interval.
     - ``closed_limit_step``
   * - Reset in mid-traffic released a running stretch and raised every core
       from level 10 to 0 in one cycle. Zero reset values disabled stretch and
       failed the commit check.
     - high
     - Fail-safe reset: throttle 15 and stretch asserted in reset, legal reset
       values, slow levels start at 15.
     - ``dir_reset_mid_traffic``, ``dir_reset_values``
   * - A deep droop held the code at 0 past the fault time, so the faulted
       agent dropped its stretch early. Idle cores with constant codes faulted
       as stuck, and a dead sensor re-stretched its siblings every cycle.
     - high
     - An out-of-range code is a droop first, the fault time must exceed the
       hold, a faulted agent finishes its hold and stops propagating, and stuck
       counts only while a sibling's code changes.
     - Droop agent unit test (deep droop, stuck on idle cluster, dead sensor)
   * - New slow levels landing mid-window made reclaim and full-rate scaling
       read 26% low, and a light core below its cap was scaled up 2.7 times.
     - high
     - Increases apply from the boundary, each core's available slots are
       counted, and full-rate scaling applies only to cap-limited cores.
     - Estimator unit test (full-rate demand), ``closed_main_path``
   * - Droop blame looked only inside the cluster, so a ramping partition on one
       cluster had a steady partition on the other cluster of its rail charged.
     - high
     - Blame spans the rail's eight cores and uses the rise over the last 64
       cycles against the 64 before.
     - Ramp limiter unit test (aggressor and victim on one rail)
   * - At level 12 the full-rate demand multiplied a 0.25% dynamic error by 4,
       putting partition demand off by 1.7%.
     - high
     - Four more fraction bits on the dynamic path and reciprocals with at least
       16 fraction bits, proven against the floating-point model.
     - Estimator unit test (demand at every level)
   * - Minimums given first with the rest water-filled on top gave 70/30 where
       weighted max-min with a floor of 40 gives 50/50.
     - medium
     - Shares are clamp(weight x lambda, lo, hi) with minimums as floors.
     - Allocator unit test (floors that bind and that do not)
   * - Watchdog limits below the stage time aborted every interval, a late
       acknowledge could complete a dropped P-state request, the reserve
       wrapped, a one-cycle commit check did not fit the clock, and the monitor
       needed 240 RAM slots, not 208.
     - medium
     - Watchdog limits commit-checked, P-state request held until acknowledged,
       reserve saturated and commit-checked, commit check registered over
       several cycles with shadows frozen, monitor deadline and read latency
       stated.
     - Configuration unit test, ``dir_commit``
   * - Gain and offset cannot be told apart at steady load with one figure per
       rail per interval.
     - low
     - The error still goes to zero, and the calibration section states how the
       two are updated.
     - Estimator unit test (calibration case)

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Stage R reclaims from counts one window old. After one idle window
       following full load, every core looked cap-limited, nothing was
       reclaimed, and all cores woke at cap 16 at the next boundary, eight
       times the step.
     - high
     - Just before each boundary the ramp limiter clamps every cap to the usage
       of the ending window plus the headroom and trims the pending grants to
       the step less the new slack.
     - ``closed_wake_all`` (short idle), ramp limiter unit test
   * - A penalized partition whose increases are refused every interval set the
       withheld flag, so no loop could integrate upward and the package budget
       stayed low for every tenant.
     - high
     - The withheld flag is raised only when the die-wide step cut the grants,
       not when a partition's allowance or the per-core rate did.
     - Ramp limiter unit test, ``closed_limit_step``
   * - A rail budget pulled down by a transient could not recover while PL1 or
       PL2 was the package minimum, because loops that are not the minimum only
       integrate downward.
     - high
     - A rail loop integrates upward whenever its rail's budget cut its cores in
       the last allocation.
     - Limit controller unit test, ``closed_rail_limit``
   * - The first trip stage and the hotspot level raised flagged cores of a
       neighbour just above its minimum far past the level of its guaranteed
       portion.
     - high
     - Stage X computes each core's guard level, the level of its guaranteed
       portion, and first-stage trip and hotspot throttling stop there.
     - ``closed_virus_neighbor``, limit controller unit test
   * - Blame by issued count charged the victim when a virus kept its issue
       count and switched to wide vector work.
     - medium
     - Blame ranks the rail's cores by the rise of a power-weighted activity
       sum with programmable per-event weights.
     - Ramp limiter unit test (rail-wide rise), ``closed_blame_mix`` (a change
       of instruction mix at a constant issue count)
   * - Nothing defined how the P-state target is chosen, and a slowed core was
       never seen as cap-limited, so its demand stayed low.
     - medium
     - The P-state policy is specified and the target is held until
       acknowledged. Available slots are counted in units of
       (16 - level) x (8 - P-state), so the full-rate demand of a slowed core
       is scaled to full speed.
     - Estimator unit test (full-rate demand at every level and P-state),
       actuator unit test (P-state handshake), ``closed_pstate``

Changed control rules
---------------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Rail 0 draws 46 W against a 40 W limit. Tenant A runs above its lo and
       is flagged, while the virus V is not, because it was idle at the last
       allocation. Raising every flagged core to 15 cut A to a third of its
       minimum and left V alone.
     - high
     - The first trip stage and the hotspot level take flagged cores in order
       of excess, largest first, and stop at their guard levels. Only an
       escalation, logged and raising GUARD_BREAK, passes a guard level, and
       only once every flagged core of the rail or hotspot sits at its guard.
       A rail or hotspot level no longer caps a core's demand below its
       guaranteed portion.
     - ``closed_virus_neighbor`` (plant power and share of the neighbour),
       ``closed_hotspot_escalation``, thermal and actuator unit tests
   * - Minimums of 25 W and 15 W, both busy on rail 0 with a 30 W rail limit,
       passed a check that only compared the minimums with the package limits.
       The neighbour then had to fall below its minimum or the rail had to stay
       over its limit.
     - high
     - Each minimum is split over the rails by the fraction of its cores on
       each, and the commit check rejects a set whose guaranteed portions on a
       rail exceed that rail's limit less the margin at the nominal voltage
       (code RAIL_MIN).
     - ``closed_rail_min_commit``, configuration unit test (code 11 cases)
   * - The eight cores of a rail move from integer to vector code at the same
       issue rate, which takes the load from 48 A to 88 A on a 100 A rail with
       a 10% margin. The load alone stays under the limit, so a trip on the
       live load does nothing, while the regulator current rings up to 103 A
       and is over the limit for six or seven samples.
     - high
     - Each rail runs a second-order model of its regulator current, driven by
       the live load of its cores and corrected by every sample, and trips on
       the peak the model reaches within the next half ring.
     - ``closed_rail_mix``, ``closed_rail_step``, ``closed_rail_limit``, rail
       guard unit test
   * - After a trip the rail sits under its setpoint for about 48 samples while
       the allocation still reports a rail cut, and the rail integrator climbs
       during each of them. It ends higher after every trip until the rail loop
       no longer binds at all.
     - high
     - A rail loop integrates upward only after a rail cut with no trip raise
       in the present or the previous interval, and each update clamps the
       budget to the rail power of its sample plus RAIL_RISE.
     - ``closed_rail_repeat``, rail guard unit test
   * - PL1 steps from 100 W down to 70 W under a 256-sample average. The
       average lags the step and stays above 70 W for about 98 intervals, and
       a trim that integrates the error of the average keeps winding down all
       that time, so the package sits near 66.5 W, under its limit for tens of
       intervals.
     - medium
     - Each package trim works on the short-window power against its target,
       and the target is fed forward into the budget. The long-window average
       only picks the target, PL2 while it is under PL1 and PL1 once it has
       reached it.
     - ``closed_limit_step``, ``closed_load_step``, limit controller unit test

Second round of rule changes
----------------------------

The changes to the rail guard's response and reset values, the P-state step
up and the commit check were read against the requirements once more. The
cases below came out of that reading.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A sample trip that fires at the rail loop's setpoint. A step from 0.7
       to 0.9 of the limit with a 10% margin rings above the setpoint for about
       16 samples, and each of them trips and cuts the load to 0.6. Once the
       loop holds the setpoint, half the samples lie above it, so a binding
       rail trips every other sample and never settles.
     - high
     - A measured sample trips only when it is over the limit itself, and only
       once per excursion.
     - ``closed_rail_setpoint`` (no sample trip while samples ring above the
       setpoint and the rail loop binds, package settling within 2% in 20
       intervals)
   * - A flagged virus doubles its energy per instruction after the
       allocation. At the guard levels set from the last window it still draws
       twice its guaranteed portion, every flagged core already sits at its
       guard level, and escalation raises the neighbour that is held at its
       minimum.
     - high
     - The guard ranks cores by their live excess, the live load from each
       core's activity in the rail model against its guaranteed portion.
       Escalation takes the cores drawing above their portion by that measure
       to 15 before any core at or below its portion, and the hotspot
       escalation uses the same order.
     - ``closed_rail_mix_neighbor`` (neighbour's plant power at or above its
       minimum), ``closed_virus_neighbor``, ``closed_hotspot_escalation``
   * - Slots gained at a P-state step up. A step up at level 15 adds slots
       that no level can take back. A grant of two levels made at a slow
       P-state and applied after a step up gives twice the slots stage R
       charged. The core also switches at the acknowledge, one cycle before
       the compensating level is output.
     - medium
     - The compensating level is output before the request is issued, and a
       step up that would need a level past 15 is not issued. Grants are kept
       in slots and converted at the core's P-state when they are applied,
       rounding toward fewer slots.
     - ``closed_pstate`` and the P-state step-up tests in doc/verification.rst
   * - A commit written ten cycles before a boundary is still in the
       sequential check when the boundary comes. Applying the unchecked set
       there would let a watchdog limit below its stage's worst case abort
       every sequence.
     - medium
     - A boundary applies only a commit whose check has passed. A commit still
       being checked waits for the next boundary.
     - The commit-offset test of doc/verification.rst
   * - The rail model resets to a nominal rail while the rail current limits
       reset to full scale, so neither the model nor a sample can trip before
       firmware writes the limits.
     - low
     - The current limit and margin of every rail reset to the values of the
       nominal rail.
     - ``closed_rail_reset_values``

Third round of rule changes
---------------------------

Two closed-loop tests missed their targets, and both misses were traced to the
plan. Stage X took a core's power to fall with every level from level 0, and
at reset values a measured sample trip had nothing to escalate on. The rules
of stage E, stage X and the rail trip were changed and read against the
requirements once more.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The rail rings with a period of 2,000 cycles, so a cut shows about 2%
       of its size at the next sample and 8% at the one after. A step from 0.5
       to 1.0 of the limit that the model misses keeps the rail over for 9 to
       10 samples. Escalating at every later sample over the limit still
       leaves 7 samples over and takes the rail down to a quarter of its
       limit, below the guaranteed portions.
     - high
     - A later sample of an excursion does not escalate by itself. It
       corrects the model, and escalation follows the forecast, which counts
       the raises made. The trip levels are held while the last sample is
       over the limit. The two-sample target rests on the prediction.
     - ``closed_rail_reset_values``, ``closed_rail_reset_mix`` (at most 2
       samples over at reset values), ``closed_rail_wrong_model`` (a load gain
       a third of the plant's, with the samples over and the neighbour's
       plant power reported, trip levels held while the last sample is over
       and no escalation without a forecast over the limit)
   * - A reset load gain taken from the highest-energy workload charges a
       neighbour running the standard mix at its guaranteed portion 3.4 times
       its real draw. It ranks as drawing above its portion and is escalated
       to 15 first, which leaves it at 9% of its minimum.
     - high
     - There is no conservative gain. The live-load event weights and the
       load gain reset to a nominal rail of the die, each event at its
       nominal energy, and firmware programs them from the characterization
       that sets the estimator.
     - ``closed_rail_reset_neighbor`` (neighbour's plant power at or above its
       minimum with every rail register at reset)
   * - At reset the live load counted issued instructions only. Eight cores
       moving from integer to vector code at the same issue rate (48 A to
       88 A against 100 A) changed no input of the model, and a virus was
       predicted 3.4 times too low.
     - high
     - The reset event weights are the nominal energies of the events, so the
       reset model sees a change of mix and a virus as the plant draws them.
     - ``closed_rail_reset_mix`` (integer to vector code at 2.9 issues a
       cycle with every rail register at reset, at most 2 samples over)
   * - A core at 2.07 of its 3 slots and cut to level 7 becomes cap-limited,
       and its demand rate jumps to 3. The next allocation gives it level 4,
       where it runs uncapped at 2.07 again, and so on. Another partition's
       allocation then alternates between 9.84 W and 9.50 W at constant
       demand, 3.5% against the 1% target.
     - high
     - A cap-limited core keeps the rate it last showed uncapped while its cap
       lies below that rate. It takes its full rate only once it is
       cap-limited at a cap that gave it at least that rate.
     - ``closed_rate_rail_cut`` (shares and core budgets within 1% of the
       model after 10 intervals of constant demand under a rail cut),
       ``closed_rate_budget_step``

Review of the fourth round of rule changes
------------------------------------------

The rate rule of the third round read a core as either cap-limited or not. We
replaced it with three fill bands (under, held and filled), a remembered rate
that steps with the ramp, a dynamic figure per offered slot, reclaim out of the
filled band and grants to filled cores only. Where the earlier rows mention
cap-limited cores, the filled band now takes their place. The new rules and
the step bound of the commit check were read against the requirements once
more. The first five cases came out of that reading, and the last was found
while the step bound was derived.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - All 32 cores wake after two idle intervals, with PL2 at 48 and a budget
       of 46, both in issue slots a cycle. Each core steps its rate one level
       to 0.375, its budget equals that demand, and a candidate that stays
       flat at that rate from level 0 gives it target level 0. The grants then
       run 4 levels a window ahead of the demand the allocation sees, and in
       window 4 the cores draw about 64 against 48 (+34%).
     - high
     - The candidate of a held or filled core is its per-slot figure times the
       slots of the level, so no budget level gives it more slots than its
       rate needs. The remembered rate steps to the cap, counted with the
       grants not yet applied, plus ``CORE_RATE_LIMIT``.
     - ``closed_wake_idle``
   * - A core at 2.07 of its 3 slots is held at level 4 (2.25 slots, where the
       old cap-limited threshold at a tolerance of 1/8 is 1.969) and issues
       1.93 to 2.03. Every window under 1.969 rewrote the remembered rate
       below the threshold, so the next window read as cap-limited always
       stepped it. The demand flipped between about 1.95 and 2.44 and moved
       the share of a neighbouring partition by about 2% against the 1%
       target.
     - high
     - Three fill bands. Only an under window rewrites the rate, a filled
       window may step it, and a held window changes nothing.
     - ``closed_held_core`` (tolerances of 1/16, 1/8 and 1/4),
       ``closed_rate_rail_cut`` (listed in ``dv/known_failures.txt``)
   * - Cores A and B share a partition whose share binds. B has been cut since
       reset (rate 3) and A is known at 0.8. The split parks A at level 13
       (0.54 slots), and when the work of A rises to that of B, A is cut below
       its remembered rate and keeps 0.8 for good. A 255-cycle stretch at half
       clock freezes the rate in the same way, and so does a stepped rate that
       a fill of 96% can never reach.
     - high
     - After ``FILL_RUNS`` filled windows in a row the rate steps. Available
       slots count only unstretched cycles, and the step is judged on the
       filled band.
     - ``closed_rate_growth``
   * - 32 cores at 2.6 slots on level 0 go idle for exactly one 512-cycle
       interval and resume. The reclaim for the idle window lands only when
       stage R ends, near cycle 440 of the next window, so that window could
       rise by 386 sixteenths against a step of 128.
     - high
     - No change of rule is needed. Just before each boundary the clamp
       lowers every cap to its usage so far plus the headroom, as the
       interface specification states.
     - ``closed_dip_invariant``, ``closed_wake_all``
   * - The step bound 32 x (headroom + 1) left out the band of the reclaim. At
       a tolerance of 1/8 and headroom 0 a step of 32 passed, while 32 cores
       at 2.6 slots reclaimed to full left 68 sixteenths of slack, and a commit
       that raised only the tolerance passed as well. At headroom 0 a core at
       1.0 slots reclaimed to 1.125 slots read as cap-limited at its own
       usage.
     - medium
     - The bound adds B, the share of the band in a full cap and one level of
       rounding (the table under Boundary clamp in doc/interface.rst), and is
       checked on every commit, one that changes only the tolerance included.
       Reclaim goes to the level that leaves the usage plus the headroom below
       the filled band.
     - ``dir_step_bound``, ``closed_min_step``, ``closed_headroom_zero``,
       ``make unit-config`` (``step_floor``), ``make unit-ramp``
       (``band_reclaim``, ``band_one_slot``)
   * - With the reclaim out of the filled band, the boundary clamp still
       lowered every cap to the whole sixteenth above its usage so far plus
       the headroom. At headroom 0 a core issuing 5.4 sixteenths was clamped
       to a cap of 6 every boundary, read filled in 6 of 20 windows, was
       granted and clamped back.
     - medium
     - The clamp lowers every cap to the band reclaim level of its usage so
       far plus the headroom, the rule of stage R, so its charge has the same
       bound B.
     - ``closed_headroom_zero``, ``make unit-ramp`` (``clamp_band``)
   * - A first form of the new bound, B = 2^(3 - k) for a shift k below 3 and
       1 above, counted the share of the band but not one level of rounding of
       the reclaim level. At a tolerance of 1/8, headroom 0, P-state 1 and a
       usage just above 9 sixteenths, the reclaim level 3 leaves a charge of
       38 against the 32 that bound allows.
     - medium
     - B is taken from an enumeration of every usage, headroom and P-state,
       which gives 3 at a shift of 2 and 2 at shifts of 3 and 4.
     - ``make unit-config`` (``step_floor``), the enumeration under Boundary
       clamp in doc/interface.rst

Cases found at the ports after the fourth round
-----------------------------------------------

The cases below came from directed and closed-loop runs at the ports of
``hrt_pmc`` against the specification, not from a reading of the plan. Each
changed the rule or its implementation as shown. These fixes have had no
second reading yet.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Four droop sources fire together every other cycle into an empty log
       for six rounds. The log keeps 14 entries and drops 11, but
       ``LOG_STATUS[31:16]`` counts 5, because every drop of one cycle (the
       re-fired sources and a write to a full log) added one.
     - medium
     - Every drop of a cycle is counted, the re-fired sources in registered
       groups, saturating at 0xFFFF, one cycle after LOG_OVERFLOW.
     - ``dir_mon_log_drops``, ``make unit-monitor``
       (``log_drops_in_one_cycle``)
   * - Cores 0 to 3 of partition 0 are stretched in every cycle. Counter 112
       is four short at every update, because the partition stretch counts
       were taken from registered copies of ``stretch`` and ``blamed_part``
       one cycle behind the per-core counters while the restart stayed in the
       read slot.
     - medium
     - The per-partition sums are registered from the ports and the
       accumulators are restarted in the write slot, where they hold exactly
       the cycles before the read slot.
     - ``dir_mon_stretch_part``, ``make unit-monitor``
       (``partition_counts_read_slot``)
   * - Every core's code alternates between 10 and 200 for 16 cycles, 256
       droop events at 16 a cycle. The 8-bit pending charge count of
       partition 0 wraps, because the charges were drained one a cycle, and
       256 charges are lost from counter 104 and the penalty history.
     - high
     - The charges of every partition leave the blame as a count in each
       cycle (``charge_count_o``), and the history and counters 104 to 111
       add the counts. Counts that come due at t0 are held for two cycles.
     - ``dir_droop_charge_burst``, ``make unit-ramp``
       (``droop_rate_overrun``, ``droop_burst_at_t0``,
       ``penalty_all_partitions``)
   * - Cores 0 to 3 of partition 0 (PART_CAP 6 W, 8 W elsewhere) issue 3
       instructions a cycle with one mix. They step down together to P-state
       4, the stage X dither leaves core 0 one level higher, and it steps
       alone to P-state 5, 6 and 7. The demand counted the non-budget slots at
       the present P-state, so each step cut its part of the share (324
       against 384, 261 against 323, 195 against 265 in 1/256 W). It ends
       below its leakage at target level 15 and issues 12 instructions an
       interval against 288 to 336 for its siblings.
     - high
     - The demand counts the non-budget slots at the firmware P-state
       ``PSTATE_TARGET[c]``, so a step of the policy leaves the slots of the
       demand in place and stage X converts the core's part of the share at
       the new P-state. Cap, step and stage X stay at the present P-state.
       Open: for a held or filled core the per-slot figure scales the dynamic
       figure at zero counts by 128N/A, so a step down from p raises the
       demand by 1/(7 - p) of that figure, 3% to 7% in this case (see the
       README's known issues).
     - ``closed_pstate_split``, ``make unit-estimator``
       (``firmware_pstate``)

Boundary charges and the package trim
-------------------------------------

Two faults were found by running cases at the ports of ``hrt_pmc`` against the
requirements and the specification. Both fixes change a rule, so they were read
against the requirements in the same way as the rounds above.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - BLAME_INTERVALS 1, BLAME_COUNT 2, every core in partition 3. One
       charge is counted in T - 295 and one in the t0 cycle T. The count of T
       was added to the window of the interval that was ending and then
       shifted into the new history, so partition 3 was cut in T although
       the window of the new interval holds one charge. A cut reached in T
       whose earlier cut ended at T was taken as a restart, with no pulse.
     - medium
     - The count of a t0 cycle is judged against the window of the new
       interval, the count and the BLAME_INTERVALS - 1 intervals before it,
       from a second window sum registered a cycle ahead. In a t0 cycle a
       partition counts as penalized only when more than one interval of its
       cut is left.
     - ``dir_blame_boundary``, ``make unit-ramp``
       (``charge_at_boundary``)
   * - PL1 = PL2 = 100 W, every core at 3 instructions a cycle moves from the
       standard to the vector mix. The short-window average read 50 to 80%
       over the limit in the first stage L after the step, the trim ran to
       its bound of -T/4 and power fell to 50 W, and the trim then swung the
       budget between 97.5 and 103.7 W, so power came within 2% only after
       26 intervals.
     - high
     - A package loop skips its integral update when the short-window average
       moved by more than floor(T/16) since the last stage L. A gain error of
       0.8 to 1.25 moves it by less than that under ki = 1/4, so the trim
       still learns the gain and leaves the transient of a load step alone.
     - ``closed_mix_step``, ``closed_mix_step_down``,
       ``make unit-limits`` (``package_load_step``)

The package trim against the calibration
----------------------------------------

Settling after a change of instruction mix was still late on two seeds of
three, and new cases with the P-state policy at reset and with a load that
starts from idle failed as well. We first took the cause to be the trim
learning the transient of the step. A rule that held the trim until P had
been at rest for three stage L, tried on a scratch copy of the RTL, did not
shorten the settling and raised the short-window peak, because the trim then
no longer acted against the ring at all. The runs pointed to the calibration.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``closed_mix_step`` on seeds 2 and 3. After the step the budget held
       steady and power sat at the limit, and some intervals later power
       drifted below it while the trim raised the budget. The calibration
       offsets were walking at ``cal_offset_step``, 1/16 W a rail and window,
       towards an error of several watts a rail that the trim had already
       learnt. Each step raised the prediction, so stage X spent the same
       budget on fewer slots, and the trim, an integrator with ki = 1/4,
       followed the walk outside the 2% band.
     - high
     - ``hrt_calibration_rail`` gives ``step_o``, the move of its prediction
       at the load level in the last update (the offset move less the
       compensation of a gain step), and both package trims add the sum over
       the rails in every stage L. Settling after the step fell to 9 and 10
       intervals on all three seeds.
     - ``closed_mix_step``, ``make unit-limits``
       (``package_calibration_shift``), ``make unit-estimator``
   * - The shifts of the package averages reached the average update straight
       from the port, the slowest path of the package block at layout.
     - low
     - The shifts are registered with the package sum, so an update uses the
       shifts of the cycle before it.
     - ``make unit-limits``, ``make pnr UNIT=hrt_limit_package``

These remain, and are listed as known issues with their figures:

- After a change of mix at a constant issue rate the draw nearly doubles for
  two intervals, and stage X then cuts it to the budget at one boundary. The
  network's ring after that cut puts the short-window average 5.2% to 6.2%
  over the limit two intervals later, whatever the trim does, because no
  interval loop sees the lobe before it comes.
- The testbench's estimator of the nominal die reads 0.73 of the plant plus
  11.6 W, so the plant gain is about 1.13 at 100 W and 1.2 at 120 W. A load
  that starts from idle reaches the limit on the budget's slew before the
  trim has learnt the gain (``closed_mix_start``), and each P-state step of
  the policy moves the load to a point with another gain
  (``closed_mix_step_pstate``). The trim learns each gain at ki = 1/4, which
  takes longer than the target allows.
