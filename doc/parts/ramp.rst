Ramp limiter
============

The ramp limiter keeps the rise of the total issue rate within ``RAMP_STEP``
per interval. It lowers caps in stage R, computes the grants for the next
window, clamps every cap to its recent usage just before the boundary and hands
the trimmed grants to the actuator. It also keeps the droop blame and the
partition penalties. The unit is ``hrt_ramp_limiter`` with the blame logic in
``hrt_ramp_blame``.

Caps are counted in sixteenths of a core's peak issue rate. A core at slow level
L has a cap of 16 - L, so caps run from 1 to 16.

Usage
-----

The usage of a core over a window, in sixteenths, is

   usage = min(16, ceil(count x scale / 2^20))

where ``scale`` is the issue-rate scale (16 / (3 x interval) with 20 fraction
bits). Stage R uses ``est_i.issued`` with the window set's ``RATE_SCALE``. The
boundary clamp uses the running count ``issue_live_i`` sampled at ``pre_t0``
with the active ``RATE_SCALE``, which is the one in force during the window that
is ending.

Because usage is rounded up, a cap set to usage plus headroom can sit slightly
above what the core really drew. We charge that rounding against the step so
that the invariant holds on issued counts:

- The excess of a core is ceil(usage) - usage, rounded up to 1/16 of a
  sixteenth. It is 0 when the product has no fraction or the usage saturates
  at 16.
- The charge of a core is 16 x max(0, cap - usage) + excess, in 1/16 of a
  sixteenth. The slack of the specification is the integer part of this.
- The budget is ``RAMP_STEP`` less the charge sum rounded up to whole
  sixteenths, saturated at 0.

``RATE_SCALE`` should be rounded down by firmware. A scale rounded up makes the
usage of a core at its cap read one sixteenth high, and the invariant then holds
only to within one sixteenth per core.

Stage R
-------

Stage R starts on ``seq_i.start[STAGE_RAMP]`` and runs in this order:

1. Usage of all 32 cores, 8 cores a cycle on one multiplier per cluster.
2. New caps, all cores in one cycle. Every cap above its target cap
   (16 - ``target_level_i``) drops to the target cap. A core with
   ``cap_limited`` low then drops to max(1, min(16, usage + ``RAMP_HEADROOM``))
   if that is lower. A cap is never raised. The new levels go out with one
   ``raise_valid_o`` pulse, and ``raise_level_o`` is 16 - new cap for every
   core, never below the slow level that was read.
3. Room per core: min(``CORE_RATE_LIMIT``, target cap - new cap) for a
   cap-limited core below its target cap, 0 for every other core.
4. Pass 1, in parallel for every partition. The allowance is
   ``PART_ALLOWANCE[p]``, or ``PART_ALLOWANCE[p] >> PENALTY_SHIFT`` while the
   partition is penalized. The partition walks the 32 core positions once,
   starting at its pointer and wrapping, and gives each of its own cores
   min(room, allowance left). Partitions use the active map ``CORE_PART``.
5. Pool. The allowance left over in every enabled partition, penalized ones
   included, is summed. Disabled partitions add nothing.
6. Pass 2, in core order from core 0. A core of an enabled, unpenalized
   partition gets min(room left, pool left) on top of its pass 1 grant.
7. Trim, in core order from core 0. Each core keeps min(grant, budget left).
   A cut therefore falls on the highest core indices first.

The pointer of a partition moves to the position after the last of its cores
that received a pass 1 grant, and stays put when none did. Pointers are kept
across intervals and updated only when stage R finishes.

``withheld_o`` is set at the end of stage R when the trim cut any grant, and
cleared when it did not. An allowance or a rate limit never sets it. It is also
set when the boundary trim cuts a grant, and holds until the next stage R ends.

Timing of stage R
-----------------

=====================  =====================================================
Event                  Cycle after the start pulse
=====================  =====================================================
``raise_valid_o``      8
``done_o``             59
=====================  =====================================================

Both move out by up to 4 cycles when the boundary clamp holds the multipliers.
The unit asserts that ``done_o`` comes within ``WC_RAMP`` (72) cycles.

An ``abort`` returns stage R to idle with no ``done_o``. Cap decreases already
sent stand. Grants, pointers and ``withheld_o`` keep their old values.

Boundary clamp
--------------

Every boundary gets a clamp, whether or not a sequence finished. Cycles are
counted from ``pre_t0``, which is t0 - 8.

=======  =====================================================================
Cycle    Action
=======  =====================================================================
t0 - 8   ``issue_live_i`` sampled, usage of cores 4k multiplied
t0 - 7   Usage of cores 4k + 1, clamp of cores 4k
t0 - 4   Clamp of cores 4k + 3
t0 - 3   ``raise_valid_o`` with the clamped levels
t0 - 1   ``grant_valid_o`` with the final ``grant_o``
=======  =====================================================================

The clamp lowers every cap to max(1, min(16, usage + ``RAMP_HEADROOM``)) where
that is lower, with the slow level read at the clamp cycle of the core. The
budget after the clamp is computed as in stage R from the clamped caps. The
pending grants are then trimmed in core order: core c keeps
min(grant, max(0, budget - sum of the stage R grants of cores 0 to c - 1)).

``grant_valid_o`` is asserted exactly once per boundary, in cycle t0 - 1. Its
grants are all zero when stage R did not finish before ``pre_t0``, or when the
sequence was aborted. ``grant_o`` holds its value until the next
``grant_valid_o``.

With these rules the caps of the next window sum to at most the usage of the
ending window plus ``RAMP_STEP``, so the total issue of a window is at most the
previous window's plus the step in issued counts. The commit check keeps
``RAMP_STEP`` at or above 32 x (``RAMP_HEADROOM`` + 1) so that the clamp slack
never takes the whole step.

Droop blame
-----------

Activity is summed per core over aligned 64-cycle spans counted from reset
release. For each core the rise is the sum of the last complete span less the
sum of the span before it. A rail leader is kept per rail, which is the core of
the rail (cores 8r to 8r + 7) with the largest rise, the lowest index winning a
tie. The rises and leaders are registered, so a droop sees spans that ended up
to 66 cycles earlier.

On ``droop_i[c].droop_event`` the droop is charged to the partition of the
rail leader when the leader's rise is above 0, and to the partition of core c
otherwise. Partitions come from the active ``CORE_PART``. ``blamed_part_o[c]``
takes the charged partition one cycle after the droop and holds it until the
next droop of core c.

Charges are counted per partition and drained one a cycle on ``charge_valid_o``
and ``charge_part_o``, round robin over partitions from the one after the last
drained. Droops of one cycle are all charged, so none is lost, but they come
out in partition order rather than core order.

Penalties
---------

Each partition keeps its charges per interval for the last 16 intervals. The
window is the present interval and the ``BLAME_INTERVALS`` - 1 before it (the
present one alone when ``BLAME_INTERVALS`` is 0 or 1). When a charge brings the
window count to at least ``BLAME_COUNT``:

- the partition is penalized for ``PENALTY_INTERVALS`` boundaries, counting the
  interval in which the cut starts as the first,
- ``penalty_o[p]`` pulses for one cycle, unless the partition was already
  penalized, in which case the cut is restarted without a pulse,
- the partition's charge history is cleared, so a further cut needs
  ``BLAME_COUNT`` new charges.

``PENALTY_INTERVALS`` of 0 disables cuts. ``penalized_o[p]`` is high while the
cut lasts. Other partitions are not affected.

Ports
-----

===================  =========  ==============================================
Port                 Direction  Use
===================  =========  ==============================================
``cfg_i``            in         Ramp, partition and blame fields, rate scale
``win_i``            in         ``rate_scale`` for stage R
``seq_i``            in         ``start[STAGE_RAMP]``, ``pre_t0``, ``t0``,
                                ``abort``
``est_i``            in         ``issued`` and ``cap_limited``
``issue_live_i``     in         Running issue count, sampled at ``pre_t0``
``activity_i``       in         Blame activity per core and cycle
``droop_i``          in         ``droop_event``
``slow_level_i``     in         Present slow levels
``target_level_i``   in         Target levels of stage X
``raise_valid_o``    out        One-cycle pulse with ``raise_level_o``
``raise_level_o``    out        Level to raise each slow level to
``grant_valid_o``    out        One pulse per boundary, in cycle t0 - 1
``grant_o``          out        Increments to apply from the next t0
``withheld_o``       out        The step cut a grant
``charge_valid_o``   out        One charge a cycle
``charge_part_o``    out        Charged partition
``blamed_part_o``    out        Partition charged for each core's last droop
``penalized_o``      out        Allowance cut in force
``penalty_o``        out        One-cycle pulse when a cut starts
``done_o``           out        End of stage R
===================  =========  ==============================================

Assertions
----------

- ``done_o`` within ``WC_RAMP`` cycles of the start.
- The grants of stage R sum to at most the stage R budget, and each is at most
  ``CORE_RATE_LIMIT``.
- The delivered grants sum to at most the budget after the clamp.
- The clamp raise comes exactly 3 cycles before t0, and ``grant_valid_o`` in
  the cycle before t0.
- Grants are zero unless stage R finished before ``pre_t0``.
- The pending charge counts never come near overflow, and a penalty pulse
  always comes with the partition penalized.

Limits
------

- The actuator applies grants one core every ``STAGGER`` cycles. An increment
  of the previous boundary applied after the clamp has read that core's slow
  level is not seen by the clamp. The invariant needs
  32 x ``STAGGER`` + 8 to be at most the interval.
- A partition pointer advances for a pass 1 grant even when the trim later
  takes that grant away.
