Unit interfaces
===============

This note is the contract between the units of ``hrt_pmc``. The ports and
registers seen from outside are in the interface specification. Types and
widths are in ``hrt_pkg``. A cycle named t0 is the boundary cycle, which is the
first cycle of the new window.

Sequencing
----------

The sequencer drives ``hrt_seq_t`` to every interval unit.

- ``pre_t0`` pulses ``PRE_T0_LEAD`` cycles before ``t0``.
- At ``t0`` every window counter (event counts, available slots, rail energy and
  sample counts) is captured and restarted. An event in the ``t0`` cycle counts
  in the new window. Captured values are stable from t0+1 until the next t0.
- The window set ``win`` and a committed active configuration ``cfg`` change at
  the end of the ``t0`` cycle, so both are valid from t0+1. The window set is
  copied from the old active set before the commit is applied.
- ``start[s]`` is a one-cycle pulse. The unit answers with a one-cycle ``done_o``
  when its stage outputs are valid. Stage outputs are held until the unit's next
  start. The thermal limiter starts with the estimator, and the sequencer moves
  on from stage E once both have answered.
- ``abort`` is a one-cycle pulse. A unit in the middle of a stage returns to idle
  without updating its stage outputs and without a done. The ramp limiter then
  delivers no grants for that sequence.

Stages run in the order E, C, L, A, X, R. Each stage unit asserts that its done
comes within its ``WC_*`` figure of its start.

Fast path
---------

Droop agent
  ``rsp_o.stretch`` goes to the core port directly. ``rsp_o.throttle`` asks for
  ``cfg.actuator.droop_level`` on the agent's core and already includes the
  throttle propagated from the siblings. ``rsp_o.fault`` asks for
  ``cfg.actuator.fault_level``.
  ``rsp_o.droop_event`` is a one-cycle pulse on the agent's own threshold 2
  crossing (a propagated stretch is not an event). ``deep``, ``shallow`` and
  ``changed`` are registered and go to the three siblings. A faulted agent drives
  ``deep`` and ``shallow`` low.

Actuator
  The output level of a core is the maximum of its slow level, the droop
  throttle and fault levels, its trip level and the emergency level while the
  synchronized emergency input or ``critical_i`` is high. The slow level is
  raised to the output level in the same cycle. The slow level also rises to
  ``raise_level_i`` in the cycle after ``raise_valid_i``, and to the
  compensating level in the cycle after a P-state step up is issued. It falls
  only by the grants of ``grant_i``, counted in slots, latched at
  ``grant_valid_i`` and applied from the next ``t0``, one core every
  ``cfg.actuator.stagger`` cycles from core 0 upward. A grant lowers the slow level by
  its whole levels at the slot P-state and never below the core's target level
  converted to that P-state. Grants not applied by the next ``t0`` are dropped.

  ``nonbudget_level_o`` is the maximum of the thermal, trip, emergency, fault and
  park levels of each core, where a core of a disabled partition is parked at
  15. ``guard_level_o`` is the lowest level whose draw fits the core's guaranteed
  portion, computed in stage X with the same search as the budget level. ``avail_o`` is the captured available-slot count, where each cycle adds
  (16 - output level) x (8 - acknowledged P-state).

Interval path
-------------

Estimator (E)
  ``est_o`` holds, per core: ``estimate`` (raw estimate, dynamic plus leakage),
  ``leak``, ``dyn_full`` and ``dyn_slot`` (calibrated with the rail gain and
  offset from the previous calibration), ``demand`` (calibrated demand at the
  demand rate, capped by ``nonbudget_level_i`` at ``pstate_target_i``, the
  firmware P-state, both sampled at start), ``issued`` (captured issue-event
  count), ``band`` (the fill band of the window) and ``rate`` (the demand
  rate, which is also the remembered rate of the next window).
  ``issue_live_o`` is the running issue count of the present window.
  ``activity_o`` is the per-cycle blame activity, the sum over events of count
  times ``cfg.estimator.blame_weight``, registered once.

Calibration (C)
  Per rail, compares the captured rail energy with the sum of the rail's raw
  core estimates times the sample count. ``gain_o`` and ``offset_o`` move by
  bounded steps. ``rail_estimate_o`` is the calibrated estimate of rail power,
  which replaces the measurement of a dropped-out rail. ``step_o`` is how far
  the last update moved the prediction at the rail's load level, and the
  package trims of the limit controller take its sum over the rails.

Limit controller (L)
  Per regulator sample it updates rail power and the package averages. Once per
  interval, at stage L, it updates PL1 and PL2 and forms ``package_budget_o``,
  which is already less the reserve and saturated at zero. The sample path of
  each rail (port register, power, window energy and dropout) is one
  ``hrt_limit_sample``, and the package averages and stage L are
  ``hrt_limit_package``. The rail loop and the trip of each rail sit in one
  ``hrt_rail_guard`` per rail, which holds three blocks, each counting the same
  frame phase from reset: ``hrt_rail_model`` (frame loads, the model step,
  correction, look-ahead and forecast excess), ``hrt_rail_rank`` (live excess,
  order, sample trip and escalation) and ``hrt_rail_loop`` (the rail loop and
  its trip hold). The guard takes the rail's samples, the cores' ``activity``
  and slow levels, ``core_alloc`` and ``guard_level_i``, and gives the rail
  budget, ``trip_level_o`` (0 for a core that is not tripped), ``rail_trip_o``
  and ``rail_guard_o``, and the live-above bit of each core (``live_above_o``)
  for the thermal limiter. Trip levels stay at or below the keep level
  (``guard_level_i`` less one for a core with a guaranteed portion) except in an
  escalation, which pulses ``rail_guard_o``.

Thermal limiter (beside E)
  ``thermal_level_o`` is 0 for a core with no thermal request. The hotspot
  loop's steps go to cores whose ``core_alloc_i.above`` is set, largest excess
  first, up to their keep levels. Only an escalation above the limit passes a
  keep level, live-above cores (``live_above_i``) first, and it pulses
  ``hotspot_guard_o``. ``hotspot_temp_o`` is latched
  at ``t0``.

Allocator (A)
  Reads ``est_i.demand``, ``package_budget_i``, ``rail_budget_i`` and the
  ``partition`` member of ``cfg``. Writes ``core_alloc_o`` and ``share_o``, raises
  ``rail_limited_o`` for every rail whose budget cut its cores, pulses
  ``min_scaled_o`` and holds ``min_scaled_flag_o`` while the minimums are
  scaled. The sum of the core budgets never exceeds ``package_budget_i``.

Actuator (X)
  Converts every core budget to a budget level and forms the target level.

Ramp limiter (R)
  At R it lowers every cap above its target and reclaims unused caps through
  ``raise_valid_o``, computes grants and reports ``withheld_o`` when the step
  less the slack cut the grants. Between ``pre_t0`` and ``t0`` it clamps every
  cap to the usage of the ending window plus the headroom, again through
  ``raise_valid_o``, trims the pending grants to the step less the new slack,
  and asserts ``grant_valid_o`` once with the grants in slots. It also keeps the
  droop blame, counts the droops charged to each partition in every cycle
  (``charge_count_o``), holds the blamed partition of each core's last droop in
  ``blamed_part_o``, and cuts the allowance of penalized partitions.

Monitor
  Takes ``hrt_mon_events_t``, the output levels and stretches, the estimates and
  the blame charges, and answers the register bus for its address range.

Register bus
------------

The configuration unit is the only APB slave. Accesses to the monitor's range
are passed on ``hrt_regbus_req_t``. ``valid`` is held with stable fields until
the monitor answers with ``ready`` for one cycle.
