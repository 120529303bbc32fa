Fast path
=========

The fast path is the 32 droop agents and the actuator. Each droop agent watches
its core's sensor code and drives that core's stretch request directly. It
also asks the actuator for a throttle level, both for itself and on behalf of
its three cluster siblings. The actuator combines every throttling source into
one registered level per core. It also converts budgets to levels in stage X,
counts available issue slots and runs the P-state handshake.

Cycle t is the cycle between rising edges t and t+1. An input "in cycle t" is
sampled at edge t+1, and an output "in cycle t" is valid from edge t. Cycle 0
is the first cycle in which the internal reset is released.

Droop agent
-----------

The sensor code is registered at the port, so the registered code in cycle t+1
is the code presented in cycle t. Threshold 2 (the deep one) is compared with
the registered code. Threshold 1 is compared with a filtered code, the minimum
of the registered code and the three registered codes before it. A falling code
therefore reaches the filter at once, and a rising code shows after at most
three more cycles.

Both compares read the thresholds active in the cycle of the compare. A commit
changes them at the end of the boundary cycle, so a code presented in the
boundary cycle meets the new thresholds. The compare never pauses and never
skips a cycle.

=================================================  ==========================================
Code below the threshold in cycle t                Result
=================================================  ==========================================
Below ``DROOP_TH2``                                ``stretch``, ``deep`` and ``droop_event``
                                                   in t+2, siblings' ``stretch`` in t+3
Below ``DROOP_TH1`` (filtered)                     ``throttle`` and ``shallow`` in t+2,
                                                   siblings' ``throttle`` in t+3
=================================================  ==========================================

Requests and holds
~~~~~~~~~~~~~~~~~~

Each agent keeps four requests. The own requests follow the agent's code, and
the sibling requests follow the ``deep`` and ``shallow`` outputs of the three
other agents of the cluster. ``stretch`` is the OR of the two stretch requests
and ``throttle`` the OR of the two throttle requests, both from one register.

The release points are R2 = min(``DROOP_TH2`` + ``DROOP_HYST2``, 255) and
R1 = min(``DROOP_TH1`` + ``DROOP_HYST1``, 255).

==================  ==========================================  =============================================
Request             Raised by cycle k when                      Released at the end of cycle k when
==================  ==========================================  =============================================
Own stretch         registered code < ``DROOP_TH2``, agent not  hold has run, and registered code >= R2 or the
                    faulted                                     agent is faulted
Sibling stretch     any sibling's ``deep`` is high              hold has run
Own throttle        filtered code < ``DROOP_TH1``, agent not    hold has run, and filtered code >= R1 or the
                    faulted                                     agent is faulted
Sibling throttle    any sibling's ``shallow`` is high           hold has run
==================  ==========================================  =============================================

A raise in cycle k asserts the request from k+1 and takes the hold H from
``DROOP_HOLD`` as it is in cycle k. A raise while the request is active takes a
new hold, so the hold counts from the last raise. The hold has run in cycle j
when j >= k + H for the last raise k. A request raised once therefore stays
asserted for at least H cycles (k+1 to k+H). The droop agent asserts that a
stretch never falls while a hold is still owed to it.

``deep`` is the threshold 2 compare with hysteresis. It is high in k+1 when the
registered code in cycle k is below ``DROOP_TH2``, or when ``deep`` was high in
k and the code is still below R2. ``shallow`` is the same on the filtered code
with ``DROOP_TH1`` and R1. Both are forced low from the first faulted cycle. A
sibling's propagated request therefore lasts until the origin's code is back
above its release point, and then for its own hold.

``droop_event`` pulses for one cycle in k+1 when the own stretch is raised in
cycle k while ``deep`` is low, which is the first compare of a new droop. A
propagated stretch never gives an event, and neither does a faulted agent.

``changed`` is high in k+1 when the registered code in cycle k differs from the
one in cycle k-1. It is first valid in cycle 3.

Sensor faults
~~~~~~~~~~~~~

A code outside [``CODE_VALID_MIN``, ``CODE_VALID_MAX``] is compared with the
thresholds like any other code, so a sensor reading 0 stretches first. The
fault rules are based on the registered code.

==============  ===================================================================
Rule            Definition
==============  ===================================================================
Out of range    The registered code is out of range in cycles k-F to k, which is F+1
                consecutive cycles with F = ``FAULT_TIME``. ``fault`` is high from
                k+1. Counting starts in cycle 1.
Stuck           A counted cycle has the agent's own ``changed`` low and at least one
                sibling's ``changed`` high. An own ``changed`` restarts the count.
                ``fault`` is high in the cycle after the S-th counted cycle, with
                S = ``STUCK_TIME`` (0 acts as 1). A cluster where no code changes
                never counts.
Changing        The code is changing in cycle k when ``changed`` is high in one of
                the cycles k-63 to k.
Clear           A faulted cycle qualifies when the registered code is in range and
                changing. ``fault`` is low from k+1 when cycle k is the C-th
                consecutive qualifying cycle, with C = ``FAULT_CLEAR_TIME`` (0 acts
                as 1). Any other faulted cycle restarts the count.
==============  ===================================================================

The range and stuck counts are held at 0 while the agent is faulted. A faulted
agent behaves as follows:

- Its own requests take no new raise. A hold that is already running is
  finished, and the request then falls whatever the code is.
- ``deep``, ``shallow`` and ``droop_event`` are low, so the siblings are no
  longer stretched or throttled by it.
- ``fault`` is high, and the actuator applies ``FAULT_LEVEL`` to the core.
- The sibling requests still work. A faulted core is still stretched and
  throttled when a healthy sibling droops.

A deep droop that outlasts the fault time keeps its stretch until the hold from
the last raise before the fault has run. ``FAULT_TIME`` must exceed
``DROOP_HOLD``, which the commit check enforces.

Reset
~~~~~

While reset is asserted ``stretch`` and ``throttle`` are high, ``deep``,
``shallow``, ``fault``, ``droop_event`` and ``changed`` are low, and no code is
registered. On release the own stretch and own throttle requests behave as if
raised in cycle -1 with a hold of 255, whatever ``DROOP_HOLD`` holds. Stretch is
therefore high in cycles 0 to 254 and falls at the end of cycle 254 at the
earliest, once the code is at or above R2.

Actuator
--------

Output and slow level
~~~~~~~~~~~~~~~~~~~~~

Any source that lifts the output above the slow level lifts the slow level in
the same cycle, so the two are always equal. One register per core drives both
``throttle`` and ``slow_level_o``. From cycle k to k+1 it moves as follows:

1. A grant applied to the core in cycle k (see below) lowers it by at most the
   increment and never below the core's ``target_level_o``. It has no effect
   when the level is already at or below the target.
2. With ``raise_valid_i`` high in cycle k, the result is raised to at least
   ``raise_level_i``.
3. The result is raised to at least the fast source level of cycle k, the
   largest of ``DROOP_LEVEL`` when the agent's ``throttle`` is high,
   ``FAULT_LEVEL`` when its ``fault`` is high, ``trip_level_i``, and
   ``EMERGENCY_LEVEL`` while the emergency is active.

Nothing else lowers the level, and the actuator asserts that every fall comes
from a grant. Stretch comes from the droop agent alone and does not pass
through the actuator. The register is 15 in reset.

Emergency
~~~~~~~~~

``emergency_i`` passes a two-flop synchronizer, and ``emergency_o`` is its
output. The emergency is active while ``emergency_o`` or ``critical_i`` is high.
An input first seen high in cycle e gives ``emergency_o`` in e+2 and every core
at ``EMERGENCY_LEVEL`` or above in e+3. ``critical_i`` in cycle k gives the
level in k+1. The assertion checks one cycle, inside the stated bound of four
cycles after the synchronizer output. The level stays after the emergency
ends and comes down only through grants.

Grant application
~~~~~~~~~~~~~~~~~

``grant_i`` is latched in every cycle with ``grant_valid_i`` high, and a later
latch before the boundary replaces an earlier one. At the next boundary T the
latched increments start. Core c gets its increment in cycle T + c x s, where s
is ``STAGGER`` (0 acts as 1), so its level changes in T + c x s + 1. The spacing
after each application is read in the cycle of that application, so a commit at
T changes the spacing from core 1 onward. Increments not yet applied when the
following boundary arrives are dropped. A boundary with no latch since the one
before applies nothing. A ``grant_valid_i`` in a boundary cycle is latched for
the following boundary, while the set latched earlier starts at this one.

Stage X
~~~~~~~

For each core, the budget level is the smallest L in 0 to 15 for which
dyn_full x (16 - L)/16 <= max(budget - leak, 0), and 15 when none fits.
Leakage cannot be throttled, so a budget below the leakage leaves no room for
the dynamic part, and a core with no dynamic figure then runs at level 0. The
compare is exact, done in integers as dyn_full x (16 - L) <= 256 x
max(budget - leak, 0) with leak and budget in 1/256 W and dyn_full in
1/4096 W. The guard level is the
same search against the guaranteed portion. The target level is the larger of
the budget level and the core's non-budget level.

========================================  ==============================
Step after start in cycle S               Cycle
========================================  ==============================
``est_i[c]`` and ``core_alloc_i[c]`` read S + c
``nonbudget_level_o[c]`` read             S + c + 2
``target_level_o``, ``guard_level_o``     S + 34, every core together
``done_o`` (one cycle)                    S + 34
========================================  ==============================

The stage thus ends 34 cycles after its start, against a worst case of 36,
which is asserted. An abort before the results land leaves both outputs
unchanged and gives no done. An abort in the start cycle cancels the start.
Both outputs are 15 in reset.

Non-budget level
~~~~~~~~~~~~~~~~

``nonbudget_level_o`` is registered every cycle. In k+1 it is the largest of
``thermal_level_i``, ``trip_level_i``, ``EMERGENCY_LEVEL`` while the emergency is
active, ``FAULT_LEVEL`` while the agent is faulted, and 15 when the core is
parked (``PART_ENABLE[CORE_PART[c]]`` is 0 in the active configuration), all
as they are in cycle k. It is 15 in reset.

Available slots
~~~~~~~~~~~~~~~

Every cycle core c has (16 - L) x (8 - P) slots, with L its output level and P
its acknowledged P-state in that cycle. At a boundary T, ``avail_o[c]`` takes the
sum over the cycles from the previous boundary to T-1, saturated at 2^23 - 1,
and holds it from T+1 until the next boundary. The slots of cycle T count in the
new window. The first window after reset starts in cycle 0, and ``avail_o`` is 0
until the first boundary.

P-state
~~~~~~~

The policy runs at each boundary T with the configuration active in T. A window
is high when the core's level was at or above ``PSTATE_LEVEL`` in every cycle
from the previous boundary to T-1, and zero when it was 0 in all of them. The
part window after reset is neither. Two counts per core go up by one (to at
most 15) for each high or zero window, and restart at 0 after any other window.

When no request is pending in cycle T:

- A step down is due when the high count is at least
  ``PSTATE_DOWN_INTERVALS`` (0 acts as 1) and the P-state is below 7.
- The firmware target is slower when ``PSTATE_TARGET[c]`` is above the present
  P-state.
- If either holds, the request is the larger of the present P-state plus one
  (for a step down) and the firmware target (when slower).
- Otherwise, when the zero count is at least ``PSTATE_UP_INTERVALS`` (0 acts as
  1) and the present P-state is above the firmware target, the request is the
  present P-state less one.
- Both counts restart at 0 when a request is made.

A request raises ``pstate_valid`` in T+1 with ``pstate_target`` stable. Both
hold until ``pstate_ack`` is high with the request valid. After an acknowledge
in cycle a, ``pstate_valid`` is low and ``pstate_current_o`` equals the target
from a+1. An acknowledge without a request is ignored. When the request is
first valid in cycle v and no acknowledge comes in cycles v to v+N-1, with
N = ``PSTATE_TIMEOUT``, ``pstate_timeout_o`` pulses in v+N and the request
stays valid. N = 0 disables the flag. In reset no request is valid and the
present P-state is 0.

Where requests meet
-------------------

============================================  ============================================================
Requests in one cycle                         Outcome
============================================  ============================================================
Commit and a code compare                     The compare uses the thresholds active in its own cycle
Raise and the end of a hold                   The raise wins, and the hold restarts
Fault and a droop raise                       The raise counts and its hold is finished after the fault
Grant application and ``raise_valid_i``       The grant is applied first, then the raise, then the fast
                                              sources, so the largest of the three stands
Grant application and a fast source           The source wins, and the slow level keeps the raised value
``grant_valid_i`` and a boundary              The new set waits for the following boundary
Stage X start and abort                       The abort wins and the stage does not run
P-state acknowledge and a boundary            The acknowledge completes, and no new request is made at
                                              that boundary
============================================  ============================================================

Verification
------------

The droop agent has a unit testbench (``dv/unit/droop_agent``). It builds one
cluster of four agents wired as in the top level and compares every output of
every agent in every cycle against a behavioural model written from this text,
which keeps raise cycles and hold lengths rather than counters. The directed
cases also check explicit cycle counts.

===================  ==================================================================  ======
Case                 Checks                                                              Result
===================  ==================================================================  ======
reset_release        Stretch in reset, 255 cycles of stretch after release               pass
latency              Own stretch in t+2, not t+1; siblings in t+3; one droop event       pass
latency_commit       Thresholds changed in the compare cycle, both ways; no glitch       pass
hysteresis           Held one code below R2, released at R2; sibling hold after that     pass
hold_8, hold_255     One-cycle dip gives exactly the hold, own and sibling               pass
propagation          Shallow droop throttles own core in t+2 and siblings in t+3         pass
deep_long            Code 0 past a 300-cycle fault time, stretch to the end of the hold  pass
stuck_idle           No fault on an idle cluster; stuck fault after 50 counted cycles;   pass
                     a pause longer than 64 cycles restarts the clear count
dead_sensor          Dead sensor from reset never re-stretches its siblings              pass
reset_mid_droop      Reset during a droop, stretch held through reset and 255 cycles     pass
random_1, random_7   40,000 cycles of random codes, commits and resets                   pass
===================  ==================================================================  ======

Eleven one-line faults in the agent (hold length, hysteresis, filter, range and
stuck counts, clear rule, event, propagation) were each caught by the testbench
or an assertion. The actuator has no unit testbench in this tree.
