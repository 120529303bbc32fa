Activity estimator and calibration
==================================

The activity estimator (``hrt_activity_estimator``) counts the activity events
of every core over each window and, in stage E, turns the counts into a raw
power estimate, a calibrated leakage figure, a full-rate dynamic figure and a
demand per core. The calibration unit (``hrt_calibration``) runs in stage C and
keeps a gain and an offset per rail that bring the estimates of the rail's
eight cores in line with the regulator energy.

The estimator arithmetic follows the fixed-point model of the reference paper
"In-filter Computing For Designing Ultra-light Acoustic Pattern Recognizers"
(section "FPGA Implementation of our SVM classifier"). The windowed event
counts are standardized by an offset and a scale that are computed offline,
multiplied by weights and summed with a bias, and one pipeline per cluster is
shared by its four cores.

The estimator is split over four files: ``hrt_activity_estimator`` (counters,
control, staging), ``hrt_estimator_mac`` (one per cluster),
``hrt_estimator_scale`` (one per cluster, with one ``hrt_divider``) and
``hrt_estimator_leakage`` (one for the die).

Ports
-----

.. list-table:: ``hrt_activity_estimator``
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``events_i``
     - in
     - 16 events of 2 bits per core, counted every cycle
   * - ``avail_i``
     - in
     - available slots of the ended window, read during stage E
   * - ``nonbudget_level_i``
     - in
     - sampled at start
   * - ``rail_voltage_i``, ``hotspot_temp_i``
     - in
     - sampled at start, cluster k uses rail k/2 and hotspot k
   * - ``cal_gain_i``, ``cal_offset_i``
     - in
     - sampled at start, from the previous calibration
   * - ``est_o``
     - out
     - all fields written at the clock edge that raises ``done_o``
   * - ``issue_live_o``
     - out
     - registered running count of ``cfg.issue_event`` in the present window
   * - ``activity_o``
     - out
     - registered sum over events of count times ``cfg.blame_weight``
   * - ``done_o``
     - out
     - one-cycle pulse, 78 cycles after start

.. list-table:: ``hrt_calibration``
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``est_i``
     - in
     - only ``estimate`` is read, at start
   * - ``rail_energy_i``, ``rail_samples_i``, ``rail_dropped_i``
     - in
     - sampled at start
   * - ``gain_o``, ``offset_o``
     - out
     - reset to 1.0 (``0x4000``) and 0, updated at the clock edge that raises
       ``done_o``
   * - ``rail_estimate_o``
     - out
     - updated with ``gain_o`` and ``offset_o``
   * - ``done_o``
     - out
     - one-cycle pulse, 13 cycles after start

Event counters
--------------

Every core has 16 counters of ``COUNT_W`` = 18 bits. A counter adds its event
input every cycle. At ``seq.t0`` the running count is copied to the window
count and the counter restarts with the event of the t0 cycle, so that event
counts in the new window. The longest window is 65,535 cycles at 3 counts a
cycle, which is 196,605 and below 2^18. A counter that would pass
2^18 - 1 holds there. This can only happen if boundaries stop arriving.

``issue_live_o[c]`` is registered from the next value of the counter selected
by ``cfg.issue_event``, so it equals that counter. The issued count of the
ended window (``est_o.issued``) is taken from it at t0, which is before a
commit can change ``cfg.issue_event``.

``activity_o[c]`` is the sum over the 16 events of the event input times
``cfg.blame_weight[e]``, registered once. It is at most 16 x 3 x 15 = 720, which
fits ``ACTIVITY_W`` = 10 bits.

Stage E
-------

All quantities below are integers in the units of their format. Rounding is
round half up, written ``round(x) = floor(x + 1/2)``, and ``sat[a, b]`` clamps
to the range.

Dynamic power
~~~~~~~~~~~~~

For core c, event e, window count n(c, e) and the window set ``win``:

.. code-block:: none

   feature(c, e) = sat[-2^15, 2^15 - 1]( round( (n - est_offset[e]) * est_scale[e] * 2^-12 ) )
   acc(c)        = est_bias * 2^12 + sum over e of feature(c, e) * est_weight[e]
   dynamic(c)    = sat[0, 2^24 - 1]( round( acc(c) * 2^-12 ) )

``feature`` has 12 fraction bits, ``est_weight`` is signed with 12 fraction
bits, ``est_bias`` is signed with 12 fraction bits and ``dynamic`` is a
``dpower_t`` (1/4096 W). ``est_scale`` is UQ0.24, so the real feature is
(n - offset) x scale and a scale of 1/sigma gives the standardized feature
directly. A scale of 2^-12 or more moves the feature by one LSB or more per
count.

Leakage
~~~~~~~

Cluster k uses the voltage v of rail k/2 and the temperature t of hotspot k,
both sampled at start. On each axis the breakpoints are
``base + i * 2^shift`` for i = 0 to 7. With d = v - ``leak_v_base``:

- d < 0 gives index 0 and fraction 0.
- d >> shift of 7 or more gives index 7 and fraction 0.
- Otherwise the index is d >> shift and the fraction is
  (d mod 2^shift) / 2^shift, held exactly in 16 bits.

The temperature axis uses the same rule. With table entries T[t][v] (``power_t``),
indices (i, j) and fractions (fv, ft) in units of 2^-16, and i+ = min(i + 1, 7):

.. code-block:: none

   row_low  = round( (T[j][i] * 2^16 + (T[j][i+] - T[j][i]) * fv) * 2^-12 )
   row_high = round( (T[j+][i] * 2^16 + (T[j+][i+] - T[j+][i]) * fv) * 2^-12 )
   leak     = round( (row_low * 2^16 + (row_high - row_low) * ft) * 2^-20 )

The rows keep 4 fraction bits beyond ``power_t``. Every core of a cluster gets
the cluster's leakage.

Outputs
~~~~~~~

With g the rail gain (UQ2.14), o the rail offset (``spower_t``), N =
``win.interval``, A = ``avail_i[c]`` and h = 16 - ``nonbudget_level_i[c]``:

.. code-block:: none

   estimate    = sat[0, 2^20 - 1]( round(dynamic * 2^-4) + leak )
   leak_cal    = sat[0, 2^20 - 1]( round( g * leak * 2^-14 + o / 8 ) )
   cap_limited = A != 0 and 128 * issued >= 3A - ((3A) >> cfg.cap_tol_shift)
   ratio       = 2^24 - 1                   when 2A <= N
               = floor( N * 2^7 * 2^16 / A ) otherwise
   factor      = round( g * ratio * 2^-14 ) when cap_limited
               = g * 4                      otherwise
   dyn_full    = sat[0, 2^24 - 1]( round( dynamic * factor * 2^-16 ) )
   demand      = sat[0, 2^20 - 1]( leak_cal + round( dyn_full * h * 2^-8 ) )

``est_o.leak`` is ``leak_cal`` and ``est_o.dyn_full`` is ``dyn_full``, so the
calibrated dynamic figure of a core that is not cap-limited is
round(g x dynamic x 2^-14). ``ratio`` has 16 fraction bits and ``factor`` 16
fraction bits, and the gain and the ratio are folded into one factor to keep
one multiply per core. The ratio is 1.0 for a core that ran unthrottled at
full clock and reaches 128 for level 15 at P-state 7. A ratio of 256 or more
needs fewer slots than half the interval, which the actuator never reports,
and it saturates instead of dividing.

Number formats
--------------

Every intermediate is exact except at the roundings named above. The table
gives the width and the bound that fixes it.

.. list-table::
   :header-rows: 1

   * - quantity
     - width
     - bound
   * - n - est_offset
     - 19 signed
     - both operands below 2^18
   * - (n - est_offset) x est_scale
     - 43 signed, as two 19 x 13 partial products
     - 2^18 x 2^24
   * - feature x est_weight
     - 32 signed
     - 2^15 x 2^15
   * - acc
     - 38 signed
     - 16 x 2^30 + 2^35 < 2^37
   * - dynamic x factor
     - 50, as two 24 x 13 partial products
     - factor < 2^26 because g < 4 and ratio < 2^24
   * - dyn_full x h
     - 29
     - 2^24 x 16
   * - leakage lerp sums
     - 38 and 42 signed
     - 2^20 x 2^16 and 2^24 x 2^16
   * - g x leak + o x 2^11
     - 38 signed
     - 2^36 + 2^31

Accuracy against the floating-point model
-----------------------------------------

The floating-point model evaluates the same equations in real arithmetic
without any rounding, clamping the real feature to [-8, 8 - 2^-12] and the real
dynamic figure to its range. Clamping is 1-Lipschitz, so each rounding error
passes through it unchanged or smaller.

- A feature is off by at most 2^-13 feature units. Times a weight of at most
  8 W per unit over 16 events, the sum is off by at most 2^-6 W.
- ``dynamic`` adds 2^-13 W, and the step to ``power_t`` adds 2^-9 W.
- The voltage fractions are exact. The rows are off by at most 2^-13 W and
  the temperature lerp is a convex combination, so ``leak`` is off by at most
  2^-9 + 2^-13 W.

The raw estimate is therefore within 2^-6 + 2^-13 + 2^-9 + 2^-9 + 2^-13 = 0.0197 W of
the model over the full coefficient range, which is under the 0.04 W (0.25% of
the 16 W full scale) target. With weights of a realistic size the feature term
is far smaller.

The full-rate demand multiplies the dynamic error by the ratio, so its
relative error is what matters. The ratio is off by less than 2^-16 and the
factor by less than 2^-17 against values of at least 0.5, so both add at most
2^-15 in relative terms. The rounding of ``dynamic`` (2^-13 W) times the
largest ratio of 128 is 2^-6 W, and the four extra fraction bits of
``dpower_t`` keep it there. The relative error of the demand is the relative
error of the dynamic estimate plus about 2^-15, plus 2^-9 W from the final
rounding, at every level.

Cycle figures
-------------

Stage E has a fixed latency of 78 cycles from the start pulse to ``done_o``,
against ``WC_ESTIMATE`` = 90.

.. list-table::
   :header-rows: 1

   * - cycle after start
     - event
   * - 1 to 64
     - walk of 4 cores x 16 events, the same step in all eight clusters
   * - 1 to 18
     - leakage for the eight clusters, one per cycle, then calibration
   * - 1 to 4
     - cap-limited test, three registered steps
   * - 5 to 64
     - slot ratios, 15 cycles per core in each cluster (launch, 12 radix-4
       steps, done, factor)
   * - 2 to 70
     - MAC pipeline (select and offset, two multiply halves, rounding sum,
       saturation, weight multiply, accumulate)
   * - 23 to 76
     - per-core output pipeline of 6 cycles, starting every 16 cycles
   * - 77
     - staging copied to ``est_o`` at the end of the cycle
   * - 78
     - ``done_o``

Assertions in ``hrt_estimator_mac`` check that the leakage and each core's
factor are ready when the output pipeline reads them. The worst margin is
3 cycles, for the factor of the first core (ready in cycle 20, read in cycle
23), so the walk order must not change without moving the divisions earlier.

Stage C finishes 13 cycles after start, against ``WC_CALIBRATE`` = 16.

Calibration
-----------

For rail r, S is the sum of the eight raw estimates of its cores, E the rail
energy (sum of ``power_t`` samples) and n the sample count, all sampled at
start. With the present gain g and offset o:

.. code-block:: none

   P               = round( g * S * 2^-14 ) + o
   rail_estimate_o = sat[0, 2^20 - 1]( P )
   e               = E - P * n

``rail_estimate_o`` uses the gain and offset in force during the window, which
are also those of every per-core calibrated figure of that window.

We use no division. The mean error per sample, e / n, and the gain correction,
(e / n) / S, are taken by shifts with kn = ceil(log2 n) and kS = ceil(log2 S),
which never overstate either quotient by more than a factor of two.

.. code-block:: none

   gain_step   = 0 if S = 0, else min( cal_gain_step, floor( |e| * 2^13 / 2^(kn + kS) ) )
   offset_step = min( cal_offset_step, floor( (floor(|e| / 2^kn) + 3) / 4 ) )

The gain step is at most half of the correction that would clear the error by
gain alone, and the offset step about a quarter of the mean error.

Gain and offset cannot be separated while the load stays put. The unit keeps a
running mean M of S (set to S at the first stage C after reset, then
M += floor((S - M) / 8) at every completed stage C) and calls the window
attributable when |S - M| >= floor(M / 8).

- In an attributable window the gain moves by ``gain_step`` in the sign of
  e x (S - M), and the offset also moves by
  -sign x min(2^21 - 1, round(gain_step x M x 2^-14)), so that the prediction
  at the mean load does not change.
- Otherwise the gain moves by ``gain_step`` in the sign of e.
- In both cases the offset moves by ``offset_step`` in the sign of e.

The gain is then clamped to [``cal_gain_min``, ``cal_gain_max``] and the
offset to [-``cal_offset_max``, ``cal_offset_max``]. A rail with
``rail_dropped_i`` set or with n = 0 keeps its gain and offset, but its mean
still advances.

At a steady load the two steps together remove between a quarter and three
quarters of the error each window, so the error goes to zero with no overshoot
while neither step is clamped. Under a varying load the gain moves on the
correlation between the error and the load departure, which vanishes only at
the true gain, and the offset follows the remaining mean error. The step of
the offset is bounded by ``cal_offset_step`` plus the compensation, which is at
most ``cal_gain_step`` x M x 2^-14.

Engineering notes
-----------------

- We sample the rail and hotspot inputs at start because both move during
  the stage, and every cluster must see the same snapshot.
- We stage the per-core results and copy them to ``est_o`` in one cycle, so an
  abort (which flushes every pipeline valid bit) leaves the previous figures in
  place. A start in the cycle of an abort is ignored.
- ``hrt_divider`` restarts on a new start, so an abort in the middle of a
  division needs no flush there. A stale done pulse can only arrive in the
  launch cycle of the next division, where it is not looked at.
- The 64-to-1 count select and the 16-to-1 coefficient select feed an 19-bit
  subtract in the same cycle. The coefficient select is shared by the eight
  clusters because they walk in lockstep.

Verification
------------

The unit testbench (``dv/unit/estimator``) drives each window's events so that
every count equals a target it chose, and compares stage E against a real-
arithmetic model of the equations above. The calibration is compared
exactly against an integer model of its update rule, and its convergence is
measured against a plant with a known gain and offset.

.. list-table:: Results with seed 1
   :header-rows: 1

   * - case
     - checks
     - result
   * - ``estimate_full_range``
     - estimate and leakage within 0.04 W, 192 cores, coefficients over their
       full range
     - largest error 0.0040 W
   * - ``estimate_saturation``
     - windows of 20,000 to 30,000 cycles, features saturated at both ends
     - largest error 0.0043 W, 743 saturated features
   * - ``estimate_standardized``
     - estimate, leakage, full-rate figure and demand, issued count and
       cap-limited flag, including zero slots and slots below half the interval
     - largest error 0.0033 W, demand within 0.15%
   * - ``demand_levels``
     - all 256 pairs of non-budget level and cap level, demand within 1%
     - largest relative error 0.32%
   * - ``counter_limit_boundary``
     - a window of 65,535 cycles at 3 counts a cycle, with 3 more in the t0 cycle
     - issued 196,605
   * - ``counter_saturation``
     - a 90,000-cycle window at 3 counts a cycle, counter held at the top
     - issued 262,143
   * - ``reset_mid_stage``
     - reset in stage E, outputs at reset values, start in the first cycle after
       reset with zero counts, then normal windows
     - pass
   * - ``issue_event_commit``
     - ``cfg.issue_event`` changed after a t0 cycle, the ended window keeps the
       old event and ``issue_live_o`` follows the new one
     - pass
   * - ``abort_mid_stage``
     - abort at a random point of stage E, outputs held, no done, clean stage after
     - pass
   * - ``issue_live_activity``
     - ``issue_live_o`` and ``activity_o`` of every core against the model every cycle
     - 361,912 cycles
   * - ``estimate_cycles``
     - start to done
     - 78 of 90
   * - ``calibration_converge``
     - gain errors of +18%, -16% and offsets of +2.5 W and -1.5 W, random load
     - error below 0.22% after 50 windows
   * - ``calibration_dropout_bounds``
     - frozen rails on dropout and on n = 0, steps and clamps
     - pass
   * - ``calibration_reset``
     - reset in stage C, then stage C in the first cycle after reset
     - pass
   * - ``calibration_cycles``
     - start to done
     - 13 of 16

Seeds 1 to 8 pass every case, with a calibration error after 50 windows of
at most 0.27%. Every check of stage E compares against the model, and every
stage C result is compared exactly with the integer model. The bench runs with
random initial register state. The timing of the pipelines at 450 MHz has been
reasoned from the stated operator delays and has not been checked by
synthesis.
