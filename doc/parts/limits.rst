Limits and thermal
==================

The limit controller turns regulator telemetry into power budgets. Every
regulator sample updates that rail's measured power, its peak-current loop,
the two package averages and the rail trip. Once per interval, in stage L, the
PL1 and PL2 loops turn the averages into package budgets, and the package
budget is formed from them and the rail budgets. The thermal limiter runs
beside stage E. It keeps the latest reading of every thermal sensor, forms one
temperature per hotspot and runs one loop per hotspot that produces a throttle
level. All loops share one fixed-point PI block (``hrt_pi_loop``).

Cycle t is the cycle between rising edges t and t+1. An input in cycle t is
sampled at edge t+1, and an output in cycle t is valid from edge t. Cycle 0 is
the first cycle in which the internal reset is released.

Formats
-------

======================  =========================================================
Quantity                Format
======================  =========================================================
Power, budgets, limits  ``power_t``, unsigned, 8 fraction bits (1/256 W)
Current                 16-bit code, 1/64 A
Voltage                 12-bit code, 1/2048 V
Temperature             12-bit code, 1/16 degree C, code 0 is 0 degrees C
Gains                   UQ4.12
PI integrator           output format with 12 more fraction bits, never negative
Package averages        22 integer bits of ``power_t`` LSBs and 16 fraction bits
Hotspot loop output     headroom in 1/16 level, 0 to 240
======================  =========================================================

PI block
--------

``hrt_pi_loop`` takes a signed error e and two UQ4.12 gains. The integrator I
is held with 12 fraction bits. One update runs in five cycles on one
multiplier, which is shared between the two gains.

#. S = I + ki x e, or S = I when up integration is disabled and e >= 0.
#. I' = clamp(S, 0, max x 2^12).
#. out = clamp(floor((I' + kp x e + 2^11) / 2^12), 0, max).

I' and the output are committed together at the end of the update. An abort
before that leaves both unchanged. The rounding is to nearest with ties
upward. The output and integrator reset to the loop's full-scale value.

======================  =========  ==============  ===================  ==========
Loop                    Error      Max             Up integration       Reset
======================  =========  ==============  ===================  ==========
Rail r                  see below  RAIL_BUDGET_MAX see below            POWER_MAX
PL1                     see below  POWER_MAX       see below            POWER_MAX
PL2                     see below  POWER_MAX       see below            POWER_MAX
Hotspot h               see below  240             always               240
======================  =========  ==============  ===================  ==========

Per-sample path
---------------

Every rail has its own pipeline. The regulator sample is registered at the
port. The 16 x 12 power product and the current margin are formed in the next
cycle, and the power is registered in the cycle after that.

- Rail power is floor(current x voltage / 2^9), so it has 8 fraction bits.
- The rail loop error is floor((RAIL_CURRENT_LIMIT[r] - current) x voltage / 2^9),
  the current margin in power terms. It is signed and fits 21 bits.
- The rail energy adds the rail power of every sample, saturating at
  2^32 - 1, and the sample count saturates at 2047. Both are captured and
  restarted at ``t0``.
- ``rail_voltage_o`` is the voltage of the latest valid sample.

Package averages
~~~~~~~~~~~~~~~~

Package power P is the sum over the four rails of the latest rail power, or of
``rail_estimate_i[r]`` while rail r is dropped out. The averages are updated
once in every cycle that registers the power of at least one rail. Two rails
sampled in the same cycle therefore give one update.

With state A held at 16 fraction bits and k = PL1_SHIFT (or PL2_SHIFT):

  A' = A - floor(A / 2^k) + P x 2^(16-k)

``pl1_power_o`` and ``pl2_power_o`` are floor(A / 2^16), saturated at
``POWER_MAX``. With k = 0 the average equals the latest P. Both states reset
to zero.

Rail loop
~~~~~~~~~

The rail loop runs once per valid sample, with the output going to
``rail_budget_o[r]``. It does not run while the rail is dropped out, so the
budget is held. It also skips a sample that arrives while its previous update
is still running, which can only happen when samples are closer than six
cycles. Upward integration is enabled when ``rail_limited_i[r]`` is set or
``binding_o`` is 2 (rail sum), and ``withheld_i`` is low. Both are read as
levels in the cycle the loop starts. A rail budget that was pulled down
therefore recovers once its current is under the limit and the allocator
reports the rail as limiting, even while PL1 or PL2 binds the package.

Latencies
~~~~~~~~~

========================================  ==================================
Output                                    Cycle, for a sample at the port in t
========================================  ==================================
``rail_trip_o`` pulse, ``trip_level_o``   t+2
``rail_voltage_o``                        t+2
``rail_power_o``                          t+3
``pl1_power_o``, ``pl2_power_o``          t+5
``rail_budget_o``                         t+9
rail energy and sample count              counted in the window that contains t+2
========================================  ==================================

A sample whose energy is added in the ``t0`` cycle counts in the new window.

Rail trip
---------

Every valid sample with current strictly above RAIL_CURRENT_LIMIT[r] pulses
``rail_trip_o[r]`` for one cycle. The trip moves through three stages on
consecutive over-limit samples of the same rail. Samples that are missing
between them do not break the sequence.

=========================  ==============================================================
Sample                     ``trip_level_o`` of cores 8r to 8r+7
=========================  ==============================================================
First over the limit       min(TRIP_LEVEL, ``guard_level_i[c]``) on cores with
                           ``core_alloc_i[c].above``, 0 on the others
Second over the limit      TRIP_LEVEL on every core
Each further one           previous level + TRIP_STEP on every core, saturating at 15
At or under the limit      0 on every core, and the sequence restarts
=========================  ==============================================================

The flags and guard levels are those present when the first sample is
registered. Releasing the trip level lowers no core by itself. The actuator
keeps the raised slow level, and the release goes through grants.

Dropout
-------

A rail drops out when no valid sample reaches the port for more than
DROPOUT_TIMEOUT cycles. If its last valid sample was at the port in cycle t,
``dropout_o[r]`` is high from cycle t + DROPOUT_TIMEOUT + 3. While a rail is
dropped out:

- its loop is not run and its budget is held,
- the package averages use ``rail_estimate_i[r]``,
- ``rail_dropped_o[r]`` is set for the captured window, which freezes its
  calibration,
- its samples still update rail power, energy and the trip.

Two consecutive valid samples restore the rail, and ``dropout_o[r]`` falls two
cycles after the second one is at the port. A gap between them long enough to
drop the rail out again restarts the count. The restoring sample already runs
the rail loop. ``rail_dropped_o[r]`` is set at ``t0`` when ``dropout_o[r]`` was
high in any cycle of the window that just ended.

After reset the counter starts as if a sample had been at the port in cycle
-2, so ``dropout_o`` cannot rise before cycle DROPOUT_TIMEOUT + 1.

Stage L
-------

At ``start[STAGE_LIMITS]`` the PL1 and PL2 loops start together, and the sum of
the four rail budgets is registered.

- PL1 error is PL1_LIMIT - ``pl1_power_o``, PL2 error is PL2_LIMIT - ``pl2_power_o``.
- A package loop may integrate upward only when it was the minimum at the last
  stage L (``binding_o`` 0 for PL1, 1 for PL2) and ``withheld_i`` is low. It may
  always integrate downward.
- ``binding_o`` is the index of the smallest of PL1 budget, PL2 budget and rail
  sum, with ties going to the lower index.
- ``package_budget_o`` is that minimum less RESERVE, saturated at zero.

``done_o`` comes in cycle s+9 for a start in cycle s, within ``WC_LIMITS`` (12).
``pl1_budget_o``, ``pl2_budget_o``, ``package_budget_o`` and ``binding_o`` change
in the cycle of ``done_o`` and are held until the next stage L. An abort before
the done leaves them unchanged. An abort in the last three cycles of the stage
comes after both loops have committed their integrators, so the next stage L
starts from the advanced integrators.

We did not build the extra clamp of a package integrator to the measured power
plus the loop's limit. The loops rely on the conditional integration alone.

Thermal limiter
---------------

Sensor capture
~~~~~~~~~~~~~~

The thermal bus is registered at the port. A reading with an id of 40 or more
is ignored. A reading for sensor s replaces its latest reading and restarts its
age, which counts cycles from two cycles after the port and saturates at
65535. Sensor s is valid in a cycle when all of these hold:

- SENSOR_ENABLE bit s is set,
- a reading has arrived since reset,
- the reading is within [TEMP_VALID_MIN, TEMP_VALID_MAX],
- its age is below TEMP_STALE_TIME.

Critical
~~~~~~~~

``critical_o`` is high in every cycle in which at least one valid sensor's
latest reading is above CRITICAL_LIMIT. A valid reading at the port in cycle t
above the limit raises ``critical_o`` in t+2, one cycle after it is registered.
It falls when no such sensor is left, because of a cooler reading, the stale
time, a disable or a range change.

Hotspots
~~~~~~~~

Hotspot h is cluster h (cores 4h to 4h+3). Its temperature is the maximum
latest reading of the valid sensors whose SENSOR_HOTSPOT is h. A scan walks one
sensor per cycle, so every hotspot maximum is rebuilt every 40 cycles. At
``t0`` the last complete scan is latched into ``hotspot_temp_o`` and
``hotspot_invalid_o``. A hotspot with no valid sensor is flagged invalid and
keeps its last temperature for leakage. The latched values lag the sensors by
up to 2 x 40 + 2 cycles.

Hotspot loops
~~~~~~~~~~~~~

At ``start[STAGE_ESTIMATE]`` the loop of every valid hotspot runs once on the
error THERMAL_LIMIT - ``hotspot_temp_o[h]``. The output u is headroom, and the
hotspot level is floor((240 - u + 8) / 16), from 0 to 15. An invalid hotspot's
loop is not run. ``hotspot_over_o[h]`` is set when the hotspot is valid and its
temperature is above THERMAL_LIMIT + THERMAL_MARGIN.

=======================================  ==========================================
Hotspot h                                ``thermal_level_o[c]`` for its cores
=======================================  ==========================================
Invalid                                  HOTSPOT_SAFE_LEVEL
Over (limit plus margin)                 hotspot level
Otherwise, ``core_alloc_i[c].above``     min(hotspot level, ``guard_level_i[c]``)
Otherwise                                0
=======================================  ==========================================

``thermal_level_o``, ``hotspot_over_o`` and ``done_o`` change in cycle s+8 for a
start in cycle s, well within ``WC_ESTIMATE`` (90). An abort before the done
leaves them unchanged.

Timing
------

Every multiply has registered operands and a registered product, with no add
behind it in the same cycle. The longest paths are these:

- the 39-bit integrator add of the PI block and the clamp compare, which sit
  in separate cycles,
- the package average update, one variable shift feeding a three-operand add
  of 39 bits,
- the four-input package sum of 22 bits,
- the per-sensor validity, a 16-bit age increment followed by a compare.

The hotspot maximum uses the scan, to avoid a 40-input maximum tree per
hotspot in one cycle.

Verification
------------

The unit benches are in ``dv/unit/limits``. Each one compares the outputs every
cycle with a reference model written from this text.

=================================  ===========================================================
Case                               What is checked
=================================  ===========================================================
``reset_values``                   budgets at full scale, trips, dropout and binding clear
``rail_power_and_loops``           rail power, voltage and rail loop on random samples
``package_averages``               both averages over random shifts
``coincident_samples``             one average update for rails sampled together
``window_energy``                  energy and sample count with ``t0`` around a sample
``trip_sequence``                  guard-limited first stage, second stage, escalation, release
``dropout_and_restore``            exact dropout cycle, held budget, estimate, restore, gaps
``rail_anti_windup``               no rise while withheld or not limited, recovery when limited
``package_budget``                 PL1, PL2, minimum, binding, reserve saturated at zero
``package_anti_windup``            no rise while withheld, or for a loop that is not the minimum
``stage_abort``                    no done and unchanged outputs after an abort
``invalid_sensors``                disabled, out-of-range and out-of-map ids, safe level
``stale_sensors``                  stale hotspot flagged invalid, recovery on fresh readings
``critical_flag``                  rise in t+2, hold, fall on a cool, stale or disabled sensor
``hotspot_maximum_and_levels``     hotspot maximum, loop levels, guard and margin rules
=================================  ===========================================================
