Verification plan
=================

Hirta-PMC is verified at the top level in one testbench, ``hrt_tb``, which
places the block in a closed loop with a model of the die: 32 cores, the
power delivery network of the 4 rails, the regulators, an RC thermal network
and the thermal sensor bus. A transaction-level reference model with real
arithmetic predicts what the block must report, and the tests compare the
block with it at the ports and registers. The testbench and the model are
written from the interface specification and the package, never from the
unit bodies.

Testbench structure
-------------------

``hrt_tb`` instantiates the block as ``u_dut`` with default parameters and
drives it from a 2.2 ns clock. Every test runs in the same binary and is
chosen with ``+test=NAME``.

==========================  ===============================================================
Part                        Content
==========================  ===============================================================
``u_dut``                   ``hrt_pmc``
``u_apb``                   APB4 master with ``write`` and ``read`` tasks
``gen_core[c].u_core``      Core plant, one per core
``gen_rail[r].u_pdn``       Power delivery network of rail r and the sensor codes of its cores
``gen_rail[r].u_vr``        Regulator telemetry of rail r
``u_rc_thermal``            RC thermal network, one node per cluster
``u_thermal``               Thermal sensor bus
``hrt_ref_pkg``             Register map, configuration mirror and reference model
``u_droop_scoreboard``      Droop agent model run beside the block, compared every cycle
==========================  ===============================================================

The testbench provides these tasks to every test:

==================================  ==========================================================
Task                                Use
==================================  ==========================================================
``reset_dut(cycles)``               Holds ``rst_ni`` low, the plant keeps running
``wait_cycles(n)``                  Waits n clock edges
``wait_boundary()``                 Waits for the next predicted boundary, checks the count
``test_fail(msg)``                  Ends the test with ``RESULT <name> FAIL <msg>``
``test_check(cond, msg)``           Fails with msg when cond is false
``reg_write``, ``reg_read``         APB access that fails the test on ``pslverr`` or unknown data
``commit_config(wait, accepted)``   Commit of the shadow set, checked against the commit model
``read_at``, ``write_at``           APB access with its setup phase in a given cycle
``observe_interval(est, alloc)``    Reads the status of the last window and scores it
``emergency_pulse(width, offset)``  Asynchronous emergency pulse off the clock edge
==================================  ==========================================================

A run ends with exactly one line, ``RESULT <name> PASS`` or
``RESULT <name> FAIL <reason>``, and a failing run exits through ``$fatal``.
An unknown test name fails. A watchdog fails a test that runs past its cycle
budget, which each test sets and ``+max_cycles=N`` overrides. ``+seed=N``
(default 1) seeds ``$urandom``. Measured figures are printed as ``MEASURE``
lines. Builds use ``--x-initial unique`` and runs may add
``+verilator+rand+reset+2``.

Before the test is dispatched the plant is reset and the block is held in
reset for 8 cycles. Closed-loop tests leave one idle cycle between APB
transfers, because back-to-back transfers of the master lose ``psel`` in the
setup phase under Verilator.

Boundary prediction
~~~~~~~~~~~~~~~~~~~

The testbench predicts every interval boundary from its own reset release
and its register mirror, and never searches for one. Testbench cycle k lies
between clock edges k and k+1. ``rst_ni`` rises on a falling edge in cycle
r, so cycle 0 of the block is cycle r + 2 and the first boundary is cycle
r + 514. Each later boundary comes one mirrored ``INTERVAL`` after the one
before, where the interval is the one in force after that boundary's commit.
A commit written in cycle w is applied at the first boundary at or after its
result cycle R = w + 54 when the commit model accepts it.

The events of a core are summed as the block samples them. The edge that
opens a boundary cycle T has just sampled cycle T - 1, and there the counts
of the closing window are taken, so the window holds cycles T_prev to T - 1
and the events of cycle T count in the next one. A boundary that is one
cycle off in the block fails through these checks:

- ``check_first_boundaries`` runs after the first reset of every test. It
  reads ``INTERVAL_COUNT`` with its setup in cycle 512 (0 expected) and in
  cycle 1025 (2 expected).
- ``wait_boundary`` reads ``INTERVAL_COUNT`` with its setup in the boundary
  cycle or, on alternate boundaries, in the cycle after it.
- A passive APB monitor checks every read of ``INTERVAL_COUNT`` in every
  test against the number of predicted boundaries before its setup cycle.
- The monitor checks every read of ``CORE_ISSUED`` with its setup from
  T + 92 (stage E at its worst case) to the next boundary against the
  plant's count of the issue event over exactly the predicted window.

Left to directed checks are the reads that the monitor does not predict:
``CORE_ISSUED`` set up between T + 1 and T + 91, where stage E may still be
running, every other status register, and the monitor range. The count of
each event other than the issue event is seen only through ``CORE_ISSUED``
after a commit of ``ISSUE_EVENT`` (``closed_counter_wrap``). Reset itself,
the fail-safe outputs and the first access after release are checked by
``dir_reset_values``, ``dir_reset_mid_traffic`` and ``dir_reset_stages``.

Configuration mirror
~~~~~~~~~~~~~~~~~~~~

Every write through ``reg_write`` is decoded into a shadow mirror. An
accepted commit is copied into the active mirror at the boundary that
applies it, and at every boundary the window set is taken from the active
mirror before the commit lands, as the specification orders it. Commits are
requested early in a window so that the check ends well before the
boundary.

The APB monitor keeps a second mirror of the fields the commit check reads
(``ref_commit_set_t``). It decodes every write the port completes without
``pslverr``, from any test task, with its byte strobes and the field widths.
The interval of the boundary prediction comes from this mirror.

Commit model
~~~~~~~~~~~~

The commit model (``dv/tb/hrt_ref_commit.svh``, part of ``hrt_ref_pkg``)
decides every commit from the mirrored shadow set: accept, or the first
failing rejection code in the order RESERVE, MIN_SUM, then codes 3 to 11.
For RAIL_MIN it mirrors the rail current limits, ``RAIL_MARGIN``,
``RAIL_NOMINAL_VOLTAGE`` and the shadow ``CORE_PART`` map, and truncates each
minimum per core as the specification does. For STEP (code 8) it mirrors
``CAP_TOL_SHIFT`` and rejects a ``RAMP_STEP`` below
32 x (``RAMP_HEADROOM`` + 1 + B), where B is the largest reclaim or clamp
charge of one core above the headroom, in sixteenths:

===================  ====  ====  ====  ======  =======
``CAP_TOL_SHIFT``    0     1     2     3, 4    5 to 7
B                    8     4     3     2       1
===================  ====  ====  ====  ======  =======

The result cycle R = w + 54 is
given once as ``REF_COMMIT_RESULT`` in the model, and ``ref_commit_applies``
picks the boundary that applies an accepted commit, the first at or after R.
The testbench, the droop scoreboard and the directed tests count from these
two.
The monitor hands it every ``COMMIT`` write the port accepts, in every test.
From the verdict and the cycle w of the write the testbench predicts
``COMMIT_STATUS`` for any setup cycle, and the monitor compares every read
of it with that prediction:

=======================  ================================================
Setup cycle              Predicted ``COMMIT_STATUS``
=======================  ================================================
up to w                  the result bits of the previous commit
w + 1 to R - 1           the same with [0] pending and [1] clear
from R, rejected         the code in [7:4] and [8], nothing else
R to T, accepted         the previous result bits with [0] and [1]
from T + 1, accepted     [9] and the previous code in [7:4]
=======================  ================================================

A shadow or ``COMMIT`` write whose setup cycle falls while a commit is
predicted pending must be refused with ``pslverr``. ``commit_config`` also
compares the verdict it reads after R with the model's. Each rule is
one case of ``ref_commit_fails`` and one entry of the order list, so a new
code is added there. The model does not cover locks, which refuse a write
rather than a commit, and it does not time a commit request made while the
port is in reset.

Plant models
------------

Core
~~~~

Each core has a workload that sets the issue rate it asks for and the mix of
events it produces.

=========  ======================  ===============================================
Workload   Issue rate (per cycle)  Event mix
=========  ======================  ===============================================
idle       0.05                    base mix
light      0.6                     base mix
heavy      2.4                     base mix
virus      2.9                     0.55 of every event per issued instruction
vector     1.5                     0.7 of each vector event (4 to 7)
=========  ======================  ===============================================

Each cycle three issue slots are drawn, each wanted with probability rate/3,
and the wanted instructions join a backlog of at most 16 from which the core
issues. The issue is limited by a credit bucket filled by
(16 - L)/16 x 3 x (8 - p)/8 x f per cycle, where L is the throttle output, p
the acknowledged P-state and f the fill of the core (``core_fill[c]``). The
bucket holds at most 4 issues, and at most 3 issue in a cycle, so the issued
count of any window stays within 4 of the integrated credit.

A real core never issues every slot a cap offers, so each core has a fixed
fill between 0.95 and 0.98, 0.95 + 0.03 x ((7c) mod 32) / 31 for core c. A
core cut below its demand issues f of its offered slots, and the backlog
keeps a run of short draws from taking it lower. A core that wants fewer
issues than that issues what it wants. A stretched core runs at half clock,
so the bucket gets half its credit in a stretched cycle. Note that stage E
counts no available slots in a stretched cycle, so a core stretched through
much of a window can issue more than its available slots and read filled.

Event 0 counts issued instructions, events 1 to 14 are drawn per issued
instruction from the mix with stochastic rounding, and event 15 counts cycles
in which work was waiting and nothing issued. A test can scale the mix of
events 1 to 14 of each core (``core_mix_scale``), which changes the energy
per instruction at an unchanged issue rate.

The P-state acknowledge is a one-cycle pulse 16 cycles after a valid
request, and the target becomes the present P-state with it. Acknowledges
can be withheld per core.

Core power is the sum over events of count times a fixed power per event,
scaled by (V/0.85)^2, plus leakage of 0.6 W x (V/0.85)^3 x exp(0.02 (T - 60)).
The current is power over rail voltage.

Power delivery
~~~~~~~~~~~~~~

Each rail is a series R-L from a 0.85 V regulator into the rail capacitance,
driven by the sum of its 8 core currents and stepped once per cycle. The
ring period is about 2,000 cycles and the damping ratio about 0.3, with
0.3 mOhm of DC drop. Each core's sensor code is 176 + 1,200 x (V - 0.85) plus
a fixed offset of up to 4 codes per core and 1 code of noise, so a lower
voltage gives a lower code. A test can add a sag to a rail or force a core's
code.

Regulators
~~~~~~~~~~

A regulator sends the inductor current and the rail voltage every 64 cycles,
rounded to the port formats. Rail r has phase 0, 23, 52 or 11 and the
phases stay apart. A test can stop the samples of a rail for any span.

Thermal
~~~~~~~

The RC network has one node per cluster with 1 K/W to a 45 C ambient, a time
constant of 3,000 cycles and coupling to the neighbouring clusters. A test
can add heat to a node. The sensor bus sends one reading every other cycle,
cycling through the 40 sensors. Sensor s reads the temperature of hotspot
s/5 with a fixed offset and 0.25 C of uniform noise. A sensor can be made
invalid (code 0xFFF) or stale (skipped on the bus).

Emergency
~~~~~~~~~

``emergency_pulse`` raises ``emergency_i`` at an offset in nanoseconds from
the call, off the clock edge, for a width in nanoseconds.

Reference model
---------------

The model in ``hrt_ref_pkg`` evaluates the specification in floating point.

- Estimate. Each feature is (count - offset) x scale x 2^-36, clamped to
  [-8, 8 - 2^-12]. The dynamic power is the bias plus the sum of feature x
  weight, clamped to the dynamic format, all from the window set. Leakage is
  interpolated bilinearly in the leakage table of the active set, with the
  position on each axis clamped to the table. The estimate is dynamic plus
  leakage, limited to the power format. The voltage is the last
  regulator sample of the rail at the port up to T - 1, which the testbench
  reads at the port on the edge that ends T - 1, and the temperature is
  ``HOTSPOT_TEMP`` of the core's cluster.
- Fill band. Each window puts a core in one of three bands by its issued
  slots against its available slots, both in 1/384 of an instruction
  (128 x issued against X = 3 x available). The thresholds are truncated
  toward the core, with t = 2^-k and k = ``CAP_TOL_SHIFT``. A window with no
  available slot is held.
- Remembered rate. Every core keeps a remembered rate M, the full rate in
  reset, and a count n of filled windows in a row below it, 0 in reset.
  Each band moves them as the table gives. The cap is the slow level
  in the boundary cycle plus the grant latched for that boundary, and the
  step is ``CORE_RATE_LIMIT`` levels, both in slots at the P-state of the
  start of stage E. Every step of M clears n. The demand rate is the
  unrounded issue rate of an under core, issued x ``RATE_SCALE`` x 2^-17 in
  1/128 of its peak held to 1.0 to 128.0, and M for a held or filled core.
  The bands and M are integer rules, the same in the exact and the
  floating-point model, with rates in 1/32768 of the peak.

  ======  ==============================  ====================================================
  Band    Fill of the window              M and n after stage E
  ======  ==============================  ====================================================
  under   below 1 - 2t, 128 x issued      M takes the issue rate, n = 0
          below max(0, X - 2 (X >> k))
  held    between the two thresholds,     M stands, n = 0
          or no available slot
  filled  at least 1 - t/2, 128 x issued  cap at or above M: M = min(full, cap + step), n = 0
          at least X - (X >> (k + 1))
                                          cap below M and n + 1 >= max(1, ``FILL_RUNS``):
                                          M = min(full, M + step), n = 0

                                          otherwise M stands, n = min(15, n + 1)
  ======  ==============================  ====================================================

- Dynamic figures. The full-rate figure dyn_full is the calibrated dynamic
  power scaled by 128 over the issue rate, for every core. The per-slot
  figure dyn_slot of a held or filled core is the calibrated dynamic power
  scaled by 128 x interval over the available slots, held just below 256.
  For an under core, and for a core with no available slot, it is dyn_full.
- Demand. A core of rate r at level L and P-state p is taken to draw
  leak + min(dyn_full x r, dyn_slot x (16 - L)(8 - p)) / 128, with the
  calibrated leakage. For an under core this is dyn_full x min(r, slots). The
  demand is that draw at the core's non-budget level and its firmware
  P-state (``PSTATE_TARGET`` of the set active at the start of stage E), so
  a step of the P-state policy leaves the slots of the demand where they
  were. For a held or filled core dyn_slot follows the available slots, so
  the dynamic figure at zero counts still raises the demand by 1/(7 - p) of
  itself on a step down from p.
- Reclaim level. The usage of a window is issued x ``RATE_SCALE`` x 2^-20
  sixteenths, rounded up and held to 16. The reclaim level of an under core
  is the largest level whose slots S at the slot P-state leave
  8 x min(16, usage + ``RAMP_HEADROOM``) below S - (S >> (k + 1)), and 0
  when no level does.
- Shares. For each enabled partition lo = min(minimum, D) and
  hi = min(cap, D), where D is the sum of ``CORE_DEMAND`` over its cores by
  the active map. The share is clamp(weight x lambda, lo, hi) for the largest
  lambda whose shares fit the budget, found by bisection in reals. When the
  sum of lo exceeds the budget, every lo is scaled by budget over that sum.
  The budget is ``PACKAGE_BUDGET``. The demand-rate tests take D from the
  model's own demands instead.
- Split. Each share is divided among the partition's cores in proportion to
  their demand.
- Ramp. The total issue rate of a window in sixteenths is 16 x issued /
  (3 x interval), from the issued counts the plant drove.


Monitor model
~~~~~~~~~~~~~

The monitor part of the model is in ``hrt_ref_monitor.svh``, which
``hrt_ref_pkg`` includes. It is transaction-level, and the testbench steps
it with what it drives and sees at the ports.

- Energy. Each completed window charges a core its ``CORE_ESTIMATE`` times
  the interval of the window set, and charges the same amount to the core's
  partition by the window set's ``CORE_PART``. The counters are 64 bits and
  wrap, and the model compares them exactly.
- Interrupts. Status and enable as firmware sees them. A set wins over a W1C
  of the same bit in one cycle, ``LOG_NONEMPTY`` follows the log and ignores
  W1C, and ``irq_o`` is the OR of status and enable.
- Event log. A 128-entry queue. Every event that fires is either written or
  dropped, and each drop is counted on its own, whether the log was full at
  the write or the source fired again while its pending bit was set. The
  count saturates at 0xFFFF. An event carries the cycle its source fired, and its entry must be
  written at least one cycle later and at most 173 cycles after it (the
  171-cycle arbitration wait, the pick and the write).
- Wait states. The largest number of wait states of every APB access, from
  the address, the direction and the cycle after reset.

Per-cycle figures stay in the testbench. A hook beside the port monitors
numbers the DUT's cycles from cycle 0, records every APB transfer with its
setup cycle and wait states, counts each core's cycles at a throttle above 0
and with stretch, forms the droop events from the sensor codes at the port
and charges droops and stretched cycles to the partition the test gives
each core. Stretched cycles before a core's first droop go to partition 0,
the reset value of the blamed partition. It keeps these counts for the last
4,096 cycles, so a counter can be compared with the count at its read slot in
the walk. With ``mon_apb_check`` set, an access that goes past its bound
fails the test at once with the address, the setup cycle and the wait states.
The monitor tests and ``dir_irq_log`` set it, and the other tests leave it
clear.

The walk moves each cycle counter at its read slot, T + 1 + (E + 1) + 2 + 2i
for counter i when no counter read is served during it, with E the
``STAGE_CYCLES`` figure of stage E (87). An event in the slot cycle counts
toward the next walk. A counter read after the walk must
therefore equal the testbench count up to the cycle before its slot,
exactly. The boundary is known to the cycle. With the reset interval it is a
multiple of 512, and after a commit it is the one multiple of 512 between
the last poll of ``COMMIT_STATUS`` that showed the commit pending and the
cycle before the first that showed it applied.

These stay with directed checks in the tests rather than the model:

- The order of entries that become pending together, which the
  specification leaves to the arbiter. Events are provoked in groups at
  least 300 cycles apart, and an entry must come from the earliest group
  that still has one.
- The exact cycle of each interrupt set, which is given only for some
  sources. ``irq_o`` is checked to the cycle for the enable and W1C writes
  and for the set-and-clear races of ``COMMIT_REJECT`` (set in R) and
  ``RAIL_TRIP`` (set in phase 0 of the rail guard's frame, every second
  frame while the rail stays over its limit).
- The cycle in which a monitor write takes effect. The first enable write of
  ``dir_mon_irq`` checks it from ``irq_o`` (the end of A1), and every later
  write and both races are placed with it.

Droop agents
~~~~~~~~~~~~

The droop agents are modelled cycle by cycle in ``hrt_ref_droop.svh``, which
``hrt_ref_pkg`` includes. The model keeps, per core, the last four registered
codes, ``deep``, ``shallow``, ``changed``, ``fault``, the range, stuck and
clear counts and the four requests. Each request is kept as its raise cycle
and the hold taken at that raise, so "the hold has run" is a compare of
cycles. Every rule of the droop agent section is modelled: both compares with
their hysteresis, the filter, the holds, propagation to the three siblings,
the out-of-range, stuck and clear rules, the faulted agent finishing its hold,
and the reset hold of 255 cycles from cycle -1.

``hrt_droop_scoreboard`` runs the model in every top-level test. It watches
only the ports:

- Completed APB writes with ``pslverr`` low are merged into a copy of the
  shadow words by byte strobe. A write of 1 to ``COMMIT`` takes the verdict
  of the commit model, and an accepted set is applied at the boundary that
  ``ref_commit_applies`` picks, from the following cycle on.
- Boundaries are predicted from the sequencer timing (cycle 512, then
  ``INTERVAL`` on from each boundary). The prediction sits in one function of
  the scoreboard, ``boundary_after``, so a shared prediction can replace it.
- Cycle 0 is found from ``rst_ni`` through a copy of the two-stage
  synchronizer, which clears as soon as ``rst_ni`` falls, so a reset pulse
  that spans no rising edge also restarts the model.

Every cycle the scoreboard checks:

=======================  ====================================================================
Output                   Check
=======================  ====================================================================
``stretch``              Equal to the model on all 32 cores, and 1 in reset and until cycle 0
``throttle``             At least ``DROOP_LEVEL`` in t+1 when the model's droop throttle is
                         high in t, at least ``FAULT_LEVEL`` in t+1 when the model's fault is
                         high in t, and exactly 15 in reset and in cycle 0
=======================  ====================================================================

The first clock edge of a run is not checked. Builds start from random
two-state values, and a flop whose random value already equals its reset
value sees no falling reset edge, so it takes the reset value only at that
edge. Seed 3 shows this at 1.1 ns on every test.

The throttle output is the largest of the slow level, the trip, thermal,
emergency and budget levels and the droop sources, and it falls only
through grants. The model does not follow the other sources, so it checks a
floor, not the value. The first mismatch fails the test and prints the core,
the cycle, the last eight codes, the active droop fields and the model's
requests.

These readings of the specification are built into the model:

- No code is registered in reset, so the code register is empty in cycle 0.
  An empty entry takes no part in a compare, in the filter or in the range
  count, and ``changed`` is low until cycle 3.
- The range, stuck and clear counts are compared each cycle with the
  ``FAULT_TIME``, ``STUCK_TIME`` and ``FAULT_CLEAR_TIME`` active in that
  cycle, so a commit can fault a sensor whose count already passed the new
  value.

Some of the droop agent is left to directed checks. ``droop_event`` and the
counts reach the ports only through the event log, the counters and
``CORE_LEVEL``, which the scoreboard does not read, because reads would
change the APB traffic of the test. ``dir_droop_model`` reads the fault bit of
``CORE_LEVEL`` and the ``SENSOR_FAULT`` interrupt at quiet points. No test
checks the exact throttle value during a droop, because it also depends on
grants and on the trip, thermal and budget levels that no model follows.

How the targets are measured
----------------------------

=====================================  ==================================================================
Target                                 Measurement
=====================================  ==================================================================
Estimate within 0.25% of full scale    Every core's ``CORE_ESTIMATE`` against the model, 0.04 W
Share within 1% of the model           ``PART_SHARE`` against the model, 1% of the model's share plus
                                       1 LSB, from the 11th interval of constant demand
Core budget                            ``CORE_BUDGET`` against the split, 1% plus 2 LSB, on rails whose
                                       ``RAIL_BUDGET`` exceeds the model's core budgets by 1%
Shares never over the budget           Integer sum of ``PART_SHARE`` at or below ``PACKAGE_BUDGET``
Settling within 2% in 20 intervals     Mean package power per window from the regulator samples
Short-window overshoot at most 5%      Average of package power updated at every sample with alpha 1/4
                                       (1/32, the ``PL2_SHIFT`` window, in the ``closed_mix_*`` tests
                                       and ``closed_part_step``). After a step that raises power at a
                                       constant issue rate (``closed_mix_step``,
                                       ``closed_mix_step_pstate``, ``closed_rail_setpoint``) it counts from the first sample, at or after the start of the third
                                       interval after the step, at which the average is within 2% of the
                                       limit. The first interval is the first one that starts after the
                                       step. Earlier samples are not counted, and the check fails when no
                                       sample comes within 2%. ``closed_rail_setpoint`` takes the mean of
                                       its last 5 windows in place of the limit.
Rail over its limit at most 2 samples  Consecutive samples at the port above ``RAIL_CURRENT_LIMIT``
Issue rate step                        Window issue rate at most the previous one plus ``RAMP_STEP``,
                                       plus 96 issues (3 per core) for the plant's credit bucket
Levels fall only through grants        A fall of a throttle output is allowed only from the boundary to
                                       8 + c x ``STAGGER`` edges after it on core c, with 4 edges of
                                       slack before the next boundary
Stretch latency                        Edges from the code below ``DROOP_TH2`` to stretch, 2 on the core
                                       and 3 on its siblings
Stretch hold                           Every stretch lasts at least ``DROOP_HOLD`` cycles
Droop agents every cycle               ``stretch`` of all 32 cores equal to the droop model, and
                                       ``throttle`` at or above its droop and fault floors, in every
                                       top-level test
Every dropped log entry counted        Entries written plus the rise of the ``LOG_STATUS`` dropped
                                       count against the events fired, with droops counted at the ports
Cycle counters at the read slot        Counters 40 to 119 after a walk equal to the testbench's count
                                       up to the cycle before each read slot, exactly
Every droop charged                    Counter 104 + p after a walk against the droop events at the
                                       ports, and the cut that ``BLAME_COUNT`` charges start
=====================================  ==================================================================

Closed-loop tests
-----------------

Every closed-loop test runs on seed 1 and uses the 512-cycle interval unless
it needs time to read the full scoreboard. Every top-level test also runs on
seeds 2 and 3 (``make test-seeds SEEDS="2 3"``), with the figures in "Figures
by seed". The estimator scale makes each
feature 0.12 times the event's rate per cycle. The weights are 0.7 times the plant's power
per event over 0.12, which keeps them under 8, and calibration makes up the
rest. Events 1 and 2 carry offsets of an eighth of the interval, given back
through the bias. The leakage table is sampled from the plant's leakage law.

=============================  ============================================================================
Test                           What it checks
=============================  ============================================================================
closed_main_path               Four partitions (heavy, virus, light, vector) with minimums and caps under a
                               binding PL1 on a 1,024-cycle interval. Estimates of every window, shares
                               and core budgets from the 11th window, the share sum in every sequence,
                               ``CORE_ISSUED`` against the plant, the issue-rate and level invariants.
closed_limit_step              PL1 of 110 W steps to 77 W and back with all cores heavy, PL2 at 110 W.
                               Settling within 20 intervals and overshoot at most 5% after each step,
                               and PL1 binding in every window (no rail, thermal or P-state limit).
closed_load_step               Light cores under a 90 W PL1 turn heavy, then a quarter turn light
                               again with the rest above the limit. Same figures and binding checks.
                               Cores 0 to 7 form a partition of their own, weighted a third of the
                               other, so the light cores are not cut in proportion with the heavy
                               ones and no P-state limit acts.
closed_mix_step                All 32 cores issue 3 instructions a cycle with the standard mix under
                               PL1 = PL2 = 100 W, core k in partition k mod 8, with the estimator
                               programmed for the nominal die, the package loops at reset and the
                               P-state policy off. Package power must be within 2% from window 20 of
                               24. Every core then moves to the vector mix at the same issue rate,
                               which raises the dynamic power per instruction by a factor of 1.78, as
                               the last binding check of the standard phase ends (inside window 0 of
                               the vector phase). Over 30 intervals, the figures and binding checks
                               of ``closed_limit_step`` with the overshoot counted from window 3 once
                               the average is within 2% of the limit, and no rail over its limit for
                               more than 2 consecutive samples. Without coverage the standard mix
                               settles from window 18 on seeds 1 to 3. After the step the average
                               first comes within 2% of the limit in window 4, and power settles
                               after 10, 9 and 9 intervals, but the short-window average peaks
                               5.21%, 6.21% and 6.02% over the limit in window 6, which fails
                               (``make top TEST=closed_mix_step COVERAGE=0 SEED=<n>``).
closed_mix_step_pstate         ``closed_mix_step`` with the P-state policy at its reset values, so the
                               P-state check of the binding reads is replaced by a print of the mean
                               P-state. Same figures and checks. Without coverage every core steps
                               down to P-state 1 in window 6 and to 2 in window 10 after the step,
                               power swings between 84.5 and 107.4 W, and it settles after 27, 20
                               and 27 intervals on seeds 1 to 3 with overshoots of 5.30%, 6.20% and
                               6.01%, which fails
                               (``make top TEST=closed_mix_step_pstate COVERAGE=0 SEED=<n>``).
closed_mix_start               The setup of ``closed_mix_step`` with the P-state policy at reset and
                               every core idle until the configuration applies, from which boundary
                               every core issues 3 instructions a cycle with the vector mix. The test
                               checks that the load starts at the boundary that applies the commit.
                               The issue rate rises from idle, so this is no step at a constant issue
                               rate and the overshoot counts over the whole phase. Over 30 intervals,
                               the figures and checks of ``closed_mix_step``. Without coverage the
                               budget reaches 100 W in window 6, the plant draws 117.5 to 122.7 W in
                               windows 8 to 12, and power settles after 30 or more, 29 and 29
                               intervals on seeds 1 to 3 with overshoots of 17.94%, 17.95% and
                               18.88%, which fails (``make top TEST=closed_mix_start COVERAGE=0
                               SEED=<n>``).
closed_mix_step_down           The setup of ``closed_mix_step`` with every core on the vector mix at 3
                               instructions a cycle from reset. Package power must be within 2% from window
                               24 of 30. Every core then moves to the standard mix at the same issue rate
                               as the last binding check ends, which lowers package power by about two
                               fifths within a cycle. The standard mix at full issue draws well above the
                               limit, so power must settle back at it. That premise is checked on the plant
                               in the last window, from each core's power less its leakage by the plant's
                               law, scaled from its issue rate to 3 x fill, with the rails sagging by the
                               extra current through the network resistance. Over 30 intervals, the figures
                               and binding checks of ``closed_limit_step`` with the overshoot counted from
                               the step on, because the step lowers power, ``PL1_BUDGET`` rising by at most
                               an eighth of the limit from one interval to the next (the second term of the
                               stage L ceiling), and no rail over its limit for more than 2 consecutive
                               samples. On seed 1 without coverage the vector mix settles from window 17.
                               After the step power falls to 43.4 W in window 2 and rises to 107.3 W in
                               window 9 under a ``PL1_BUDGET`` of 92.9 W, so power settles after 13
                               intervals, with a short-window peak 6.46% over the limit, a largest
                               budget rise of 11.45 W and 184.8 W for the standard mix at full issue.
                               Seeds 2 and 3 settle after 15 and 12 intervals with peaks of 5.56% and
                               5.70% (fails, ``make top TEST=closed_mix_step_down COVERAGE=0 SEED=<n>``).
closed_part_step               The setup of ``closed_mix_step`` under PL1 = PL2 = 90 W. The cores of
                               partitions 4 to 7 issue 3 instructions a cycle with the standard mix and
                               those of partitions 0 to 3 idle, about 104 W unthrottled, and package power
                               must be within 2% from window 20 of 24. At the next boundary the idle cores
                               move to the vector mix at 3 a cycle. They reach it through the ramp limiter,
                               so the overshoot counts from the step on. The premise that the load at full
                               issue is at least 30% over the limit is checked on the plant in the last
                               window, as in ``closed_mix_step_down``. Over 30 intervals, the same figures
                               and checks as ``closed_mix_step_down``. On seed 1 without coverage the
                               package settles before the step. After it ``PL1_BUDGET`` lies between
                               77.9 and 80.1 W through windows 0 to 3 while the interval means are 93.8,
                               102.8, 87.6 and 69.9 W, with a short-window peak 10.49% over the limit in
                               window 1. Power then rises to 93.6 W in window 13 at a budget of 85.5 W
                               and settles after 26 intervals (fails,
                               ``make top TEST=closed_part_step COVERAGE=0``).
closed_rail_limit              A virus on rail 0 under a 50 A limit. No rail over its limit for more
                               than 2 consecutive samples over 30 intervals.
closed_virus_neighbor          A virus partition and a neighbour with an 8 W minimum on rail 0 and
                               hotspot 0, the rail model programmed. The thermal limit is set 2 C under
                               the hotspot 0 temperature of a first run with only the rail binding (mean
                               of ``HOTSPOT_TEMP`` over the last 4 of 24 windows). The rail 0 limit is
                               then lowered from 40 A to the mean rail 0 current under both limits plus
                               4 A (last 4 of 8 windows), when that is lower. Both limits binding
                               together in at least 20 of 30 windows read (a rail trip or the rail 0
                               budgets cut below their demands, and steps from a model of the hotspot
                               loop). The neighbour's plant power at or above its minimum in every
                               window, its share at or above its lo and its core budgets within 2 LSB
                               of it.
closed_rail_step               Rail 0 steps from light work to a virus under a 60 A limit, and the step
                               reaches the rail through the ramp grants. No rail over its limit for more
                               than 2 consecutive samples over 24 intervals.
closed_rail_mix                The eight cores of rail 0 move from integer to vector code at an issue
                               rate of 2.07, about 42 A to 88 A against a 100 A limit and a 10 A margin.
                               No rail over its limit for more than 2 consecutive samples.
closed_rail_repeat             Rail 0 alternates between integer and vector code every three intervals.
                               ``RAIL_BUDGET`` at most the rail power of its sample plus ``RAIL_RISE``
                               in four reads a window, a trip in each of the six vector blocks, and no
                               rail over its limit for more than 2 consecutive samples.
closed_rail_min_commit         Minimums that fit the package limits but not rail 0 rejected with
                               RAIL_MIN (11), then accepted with one tenant moved to rail 1.
closed_rail_sync_step          The eight cores of rail 0 issue about 2.9 a cycle with the issue event
                               only (about 36 A). 256 cycles into a window all eight switch in one
                               cycle to the full virus mix, about 180 A at the caps they hold, against
                               a 60 A limit. The rail 0 plant load back under the limit before the next
                               boundary with no level lowered, an EV_RAIL_TRIP entry for rail 0, and no
                               rail over its limit for more than 2 consecutive samples.
closed_rail_mix_neighbor       A virus partition at 0.4 of the virus mix beside a neighbour held at its
                               8 W minimum by a 40 A limit on rail 0. In mid-window the virus moves to
                               the full mix at the same issue rate, which doubles its energy per
                               instruction. The neighbour's plant power at or above its minimum in all
                               28 windows from 4 before the change, and no rail over its limit for more
                               than 2 consecutive samples.
closed_rail_setpoint           Rail 0 runs heavy work at 0.7 of a limit set from its measured load, with
                               a 15% margin, and steps to about 0.9 of the limit by a change of mix at
                               an issue rate of 2.07. The case must be set up: at least 8 samples above
                               the setpoint, none over the limit, and the rail budget below its cores'
                               demand in at least 15 of 30 windows. Then every EV_RAIL_TRIP entry of
                               rail 0 matched by a predicted peak within 1% of the limit in the
                               testbench rail model, and package power within 2% of the mean of the last 5 windows
                               from at most 20 intervals after the step. The change of mix raises power at a
                               constant issue rate, so the short-window overshoot against that mean counts from
                               the third interval after the step, once the average has come within 2% of it, and
                               must be at most 5%.
closed_rail_reset_values       A virus on rail 0, about 180 A of demand, with every register of the rail
                               guard at its reset value (``RAIL_CURRENT_LIMIT`` and ``RAIL_MARGIN`` read
                               back against the register table). The 125 A reset limit binds rail 0 (a
                               rail budget below its cores' demand, a trip or a sample over the limit),
                               and no rail is over its limit for more than 2 consecutive samples over 30
                               intervals.
closed_rail_reset_mix          The eight cores of rail 0 move from integer to vector code at 2.9 issues a
                               cycle with every rail register at reset, about 57 A to 121 A against the
                               125 A reset limit, with the ring above it. Every rail register read back
                               against the register table, the load raised by half, a trip or a sample
                               over the limit, and no rail over its limit for more than 2 consecutive
                               samples over 16 intervals.
closed_rail_reset_neighbor     A virus partition (cores 0 to 5) at 0.4 of the virus mix beside a
                               neighbour (cores 6 and 7) with an 8 W minimum, every rail register at
                               reset. In mid-window the virus moves to the full mix at the same issue
                               rate, about 82 A to 148 A of load. Every rail register read back, the
                               reset limit binding rail 0 (a trip, a sample over the limit or a rail
                               cut), and the neighbour's plant power at or above its minimum in all 28
                               windows from 4 before the change. The samples over the limit are
                               reported.
closed_rail_wrong_model        The layout of ``closed_rail_mix_neighbor`` with the rail model programmed
                               from the plant except for a load gain of a third. The samples over the
                               limit and the neighbour's plant power are reported. Checked: the
                               neighbour at or above its minimum in all 28 windows, at least one trip
                               raise, every core raised by a trip at or above its raised throttle until
                               the first evaluation whose last sample is not over, and every
                               EV_RAIL_GUARD entry explained by an evaluation that may have logged it,
                               with a forecast of the testbench model within 1% of the limit or over it
                               or a first sample over the limit in the two frames before it.
closed_hotspot_escalation      Two tenants with minimums on hotspot 0, which carries 30 C of outside heat
                               against a 70 C limit. EV_HOTSPOT_GUARD for hotspot 0, ``GUARD_BREAK`` and
                               ``irq_o`` within 40 windows, and no guard entry before the heat.
closed_hotspot_order           Hotspot 0 carries 30 C of outside heat against a 70 C limit, and two
                               partitions hold its cores with minimums of 12 W above their demand, so
                               no core is flagged and every step is an escalation. Cores 0 and 1 run
                               heavy work except in the last 160 cycles of each window, and cores 2
                               and 3 only in those cycles, with ``RAIL_LOAD_OFFSET`` doubled. For each
                               of 40 sequences the premises are checked from the ports: cores 2 and 3
                               live-above and cores 0 and 1 not (frame loads at latencies 1 to 3 over
                               the two frames before stage E, against the budget of the allocation
                               before, which is the guaranteed portion of an unflagged core), and each
                               share at most its cores' demand. Where they hold and the budget level
                               of the stage X model is below 15, a target above the budget level on
                               core 0 or 1 requires level 15 on cores 2 and 3. At least 10 sequences
                               checked, at least one with hotspot levels on cores 2 or 3 alone, and an
                               EV_HOTSPOT_GUARD entry for hotspot 0.
closed_wake_all                32 idle cores wake to a virus at once, then one idle window follows full
                               load. Issue-rate invariant in every window.
closed_partition_delete        A throttled partition is deleted and one of its cores moved in the same
                               commit. Parked cores at level 15 with no budget or share after the first
                               sequence, their issue within the one-sixteenth cap, and the moved core
                               lowered by at most one grant.
closed_interval_commit         A commit from 1,024 to 512 cycles with new coefficients mid-traffic. The
                               window that closes at the commit is estimated with the old set.
closed_dropout                 Rail 1 stops sending for three intervals mid-window under a binding PL1.
                               Flag after the timeout, calibration and rail budget held, plant package
                               power within 5% of PL1, flag cleared after two good samples.
closed_droop_in_throttle       A code below threshold 2 on core 5 while every core is budget-throttled.
                               Stretch latency, hold on the core and its siblings, droop throttle, and
                               levels coming back only through grants.
closed_counter_wrap            Cores 0 to 3 drive 3 counts on every event in every cycle. Each of the 16
                               events is the issue event for one 512-cycle window, with ``CORE_ISSUED``
                               of all 32 cores against the plant. Two 65,535-cycle windows then end with
                               every counter of cores 0 to 3 at 196,605: ``CORE_ISSUED`` of events 15
                               and 9, and a raw estimate that is an exact integer sum over the 16 counts
                               (scale 2^-8 per count, weights of 1 to 7 W, zero leakage), so a count off
                               by one in any event changes it.
closed_calibration             Every rail alternates between light and heavy work in blocks of sixteen
                               intervals, with no leakage table.
                               ``CAL_GAIN`` and ``CAL_OFFSET`` of each rail after N0 + 32 intervals, with
                               N0 taken without the compensation term, against the plant's gain and offset, which follow from the plant's voltage
                               scale and leakage law and the programmed estimator gain of 0.7, within the
                               convergence bound of the specification.
closed_min_scaled              Four partitions with 30 W minimums and every rail budget clamped at 15 W
                               by ``RAIL_BUDGET_MAX``, so the rail sum pulls the package budget below
                               the sum of the minimums. Shares
                               against the reference model's scaled minimums, core budgets within the
                               package budget less the reserve, the minimums-scaled flag against the
                               model's case, the ``MIN_SCALED`` interrupt and its log entry.
closed_thermal                 Cluster 0 heated above a 70 C limit must settle within ``THERMAL_MARGIN``
                               of the limit (plant temperature). Hotspots 1 and 2 lose every sensor to
                               invalid and stale readings, and their cores must reach
                               ``HOTSPOT_SAFE_LEVEL`` with the flag, interrupt and log entry. A reading
                               above ``CRITICAL_LIMIT`` must bring every core to the emergency level
                               within 3 cycles of the reading at ``therm_i``.
closed_pstate                  A model of the P-state policy predicts every request of two parked cores
                               from the stage X model's target levels, through steps down and back up,
                               at least 20 of the 40 boundaries per core. Requests are held with a
                               stable target until a late acknowledge, and a request never
                               acknowledged raises ``PSTATE_TIMEOUT`` after the timeout, stays valid and
                               is logged.
closed_pstate_ack_grant        Cores 28 to 31 at full demand are parked down to P-state 7, then released
                               under a 14 W partition cap with ``PSTATE_LEVEL`` 15, one relief window
                               and ``CORE_RATE_LIMIT`` 15, so a step up is due at every boundary. Each
                               core acknowledges in its own grant cycle. The level after that cycle must
                               equal the grant of the stage R that read the core's band, level and
                               target, applied at the slot P-state of the cycle and stopped at the floor
                               (8 or more such cycles known, 4 or more lowering the level), so a core
                               that read held or under keeps its level. Step-up checks below.
closed_pstate_grant_after_up   The same release with the acknowledge two cycles after the request, so
                               that 8 or more grants land at the new P-state before the next stage X.
                               Step-up checks below.
closed_pstate_up_levels        Cores 16 to 31 at full demand and P-state 1 are set to levels 0 to 15 by
                               sensor faults at ``FAULT_LEVEL`` 1 to 15 with grants off. Before the
                               faults each core's ``CORE_BUDGET`` must be the model's demand less one
                               LSB and its level the one stage X gives that budget at P-state 1. A
                               full core's budget is below its level-0 draw, so only the spread term
                               can keep it at level 0, and the core left at level 0 is the one whose
                               spread clears that draw by the most. The firmware target then drops
                               to 0.
                               Each core steps up once from its own level with exactly the
                               compensating level in the first cycle of the request, and the core at
                               level 15 never requests. Step-up checks below.
closed_rate_budget_step        Core 0 issues 2.07 of its 3 instructions a cycle and is not filled in at
                               least 3 of 4 baseline windows. Alone in partition 1 on a 1,024-cycle
                               interval, its budget is set by the partition cap to 90%, 70% and 50% of
                               its unthrottled plant power. In each phase of 28 intervals its plant power
                               must lie between one level step under the budget and its spread term
                               (1/32 of a step) above it from interval 20 on, and its target level
                               (``CORE_LEVEL``) must never turn back after settling. The level step is
                               8 slots of its plant dynamic power per issued slot. Each window's
                               ``CORE_BUDGET``, target level, model rate and band, stretched
                               cycles, stage X inputs, candidate powers and rail 0 calibration are
                               printed, and the windows whose budget is off the cap by more than 1% are
                               reported. ``+cal_freeze`` holds the calibration of every rail.
closed_rate_thermal            The same core with every sensor of hotspot 0 invalid and
                               ``HOTSPOT_SAFE_LEVEL`` 3, which leaves it 104 slots against the 82 to 84
                               it issues. ``CORE_DEMAND`` within 1% of the floating-point demand of the
                               model in each of 10 windows, the target level at 3 or above, the core
                               not filled in a majority of them, and the demand that a cut by the level's
                               slots alone would give at least 2% away from the model's.
closed_rate_rail_cut           Rail 0 carries partition 0 (core 0 at 2.07 issues a cycle, cores 1 to 3 at
                               the full rate) and partition 1 (cores 4 to 7 at the full rate), and a 36 W
                               ``RAIL_BUDGET_MAX`` cuts it. After 10 intervals of constant demand, in
                               each of 6 intervals, the share and the sum of the core budgets of every
                               partition within 1% of the model, which takes the shares, the split and
                               the rail cut from the model's own demands and the captured rail budget.
                               No allocation may change by more than 1% twice in a row in opposite
                               directions and rail 0 must be cut. In every scored window the model's
                               demand of core 0 must lie at least 2% under its full-rate demand (the
                               calibrated leakage plus dyn_full).
closed_wake_idle               All 32 cores run heavy work under a binding 100 W PL2 (PL1 200 W) and
                               wake from two and from six idle intervals. Cores 16 to 31 then turn
                               light in a partition of their own while PL2 steps to 80 W, and the heavy
                               partition beside them must get a share under 98% of its demand. Last,
                               the light cores step to 3.0 issues a cycle. Each of these four steps must
                               settle within 2% of the limit in 20 intervals with a short-window
                               overshoot of at most 5%. In every window the package budget must equal
                               the lower loop budget with no rail sum under it, no hotspot may reach
                               95 C and every core must stay at P-state 0.
closed_held_core               Core 0 at 2.07 issues a cycle, alone in partition 1, beside 31 heavy
                               cores that are share-limited under a 100 W PL1 and PL2, on a 1,024-cycle
                               interval with the estimator at the plant's gain and ``RAMP_STEP`` 160.
                               At ``CAP_TOL_SHIFT`` 4, 3 and 2 in turn, the core runs uncut, is cut by
                               a partition cap worth 60 of its issued slots, and is then given a cap
                               worth 97, above the 96 slots of level 4 and under the 104 of level 3
                               at its fill. Caps are its calibrated leakage plus that many slots at its
                               measured dynamic power per issued slot. After 10 constant intervals, in
                               each of 6 scored windows: core 0's ``CORE_DEMAND`` within 1% of the
                               model, every partition's share within 1% plus 1 LSB and its core
                               budgets within 1% plus 8 LSB of the model fed with its own demands, and
                               package power within 2% of the limit. The model must know every demand
                               in at least 3 of the 6 windows. The core must sit at level 3 or 4 and
                               not under in more than half of them at every tolerance, checked after
                               all three have run.
closed_rate_growth             Cores 9 and 13 on rail 1, in two clusters, form partition 1 beside light
                               cores, with ``FILL_RUNS`` 4 and no limit binding. Core 9 is set apart
                               three times, and each time the late-window output levels of the two
                               must come within one level of each other within ``FILL_RUNS`` + 10
                               intervals and stay there. First, core 9 issues 2.4 a cycle, reads
                               under at least once at ``CAP_TOL_SHIFT`` 4, and is cut by a partition
                               cap of 55% of the pair's plant power to fewer slots than that rate
                               needs, before its work rises to core 13's 3.0. Second, at
                               ``CAP_TOL_SHIFT`` 3 under a new cut, a forced code below threshold 2
                               stretches core 9 for at least ``DROOP_HOLD`` cycles. Third, rail 1 runs
                               full work under a 36 W ``RAIL_BUDGET_MAX`` (rail budget under 95% of
                               its demand) while core 9 idles until it is reclaimed to level 8 or
                               above, and its work then rises to 3.0.
closed_dip_invariant           All 32 cores at 3.0 issues a cycle dip for single intervals, to idle,
                               to half work and in 16 random dips on a fixed seed of the test (each
                               core taken with probability one half to a random part of its work).
                               Full work returns for 4 windows after the first two dips and for 1 to
                               3 after each random one. The issue-rate invariant in every window,
                               with the largest rise over the dips reported against ``RAMP_STEP``.
closed_min_step                All 32 cores at 87% of their peak, with ``RAMP_STEP`` committed at the
                               code-8 bound for ``CAP_TOL_SHIFT`` 3 (B = 2), once at
                               ``RAMP_HEADROOM`` 1 (step 128) and once at 0 (step 96), step to full
                               work. The issue-rate invariant in every window, and the total issue
                               rate after 16 windows of full work at least 90% of the die's peak in
                               both runs.
closed_headroom_zero           Core 0 at 1.0 issues a cycle beside light cores at ``RAMP_HEADROOM`` 0
                               and ``RAMP_STEP`` 128, with no limit binding. Over 20 intervals after 6
                               to settle, the core must have left level 0, its band, taken from the
                               issued count and the available slots at the ports, must never be
                               filled, and its output level must never fall (no grant), watched to one
                               boundary past the last window.
closed_pstate_split            Cores 4p to 4p + 3 form partition p, every core issues 3.0 a cycle with the
                               same mix on a 512-cycle interval, and ``PART_CAP`` is 6 W for partition 0
                               and 8 W for the others, with the P-state registers at reset and no other
                               limit. The cores of partition 0 step down from P-state 0, and the test runs
                               72 intervals. A step of a core of partition 0 is scored against its siblings
                               that hold their P-state across it, over up to three windows on each side in
                               which no other core of the partition steps. Each window after the step must
                               keep the core's part of ``PART_SHARE`` (its ``CORE_BUDGET``) within 5% plus
                               one level step at the new P-state of its mean before the step, carried by
                               the siblings' change over the same windows. The same holds for the model
                               demand wherever the model knows it. A step is scored only where the core's
                               ratio to its siblings stayed within 5% of its mean in at least two windows
                               before it, because the demands of all four cores move by tens of percent in
                               the windows after reset. At least half of the steps must be scored. Every
                               ``CORE_BUDGET`` of partition 0 must be within 1% plus 2 LSB of
                               ``PART_SHARE`` split by the model's demands, from interval 8, wherever the
                               model knows all four demands, and it must know them in at least half of the
                               sequences. From interval 40 no core of partition 0 may sit at P-state 7
                               while a sibling runs faster, and the issued count of each core in every
                               interval must lie within two level steps at the fastest P-state of the
                               partition, plus 5% for fill and estimate noise, of the median of its
                               siblings. Two level steps are allowed because the target of each core can
                               sit anywhere from one level step under its budget to m/32 of a step over it.
                               Run with ``make top TEST=closed_pstate_split COVERAGE=0``.
=============================  ============================================================================

``closed_hotspot_order`` fails for an escalation that follows the budget
excess and the index without the live-above rule. No core of the hotspot has
a budget excess, so that order puts the first escalated steps on core 0 while
cores 2 and 3 are still below 15. The checked sequences rest on
the exact budget levels of the stage X model, so a target above the budget
level can only come from the hotspot level in this case (no trip, fault,
emergency or parked core).

The step-up checks run every cycle on the cores of the three step-up tests:

- A step up issued at T has its compensating level
  16 - floor((16 - L)(8 - p)/(9 - p)) in the output in T+1, and none is issued
  at level 15.
- The slots at the slot P-state, (16 - L)(8 - s), never rise from one cycle to
  the next outside the core's grant cycle, so the issue rate cannot grow
  across a step up.
- A grant lowers the level by at most ``CORE_RATE_LIMIT`` x 8 slots converted
  at its slot P-state, and never below the target level of the model
  converted to that P-state from the P-state stage X read.
- After a step up and until the next stage X, the slots at the present
  P-state are at most those of the model's budget level at that P-state.

The issue-rate and level invariants are reported as in every closed-loop test.

The issue-rate invariant takes the step of a window from the set active at
the boundary that closes it, while the grants that opened the window were
computed under the set before. A commit that lowers ``RAMP_STEP`` while the
cores ramp is therefore checked one window early, so ``closed_min_step``
commits its step only after 10 windows of steady work and waits 10 more
before the step to full work.

Stage X model
~~~~~~~~~~~~~

Every closed-loop test runs a model of stage X beside it
(``hrt_closed_stagex.svh``, with the arithmetic in ``hrt_ref_stagex.svh``).
For each sequence it computes every core's target level with the budget level
search of the specification, the spread term and the parked rule, from these
inputs:

==============================  =====================================================================
Input                           Source
==============================  =====================================================================
Issued count                    Plant events at the port, window by window
Available slots                 (16 - L)(8 - P) summed over the unstretched cycles of the window,
                                from ``throttle``, ``stretch`` and the acknowledged P-state at the
                                ports
Band                            Integer rule of the specification from the issued count, the
                                available slots and ``CAP_TOL_SHIFT`` of the active set
Dynamic figures and leakage     Integer stage E equations of the specification (dyn_full, dyn_slot
                                and the calibrated leakage) on the window counts, the last
                                regulator voltage and ``HOTSPOT_TEMP``
Gain and offset                 ``CAL_GAIN`` and ``CAL_OFFSET`` read after stage C of the sequence
                                before
Remembered rate and run count   Kept by the testbench at every boundary from cycle 0, whether or
                                not the sequence is modelled (below)
Budget                          ``CORE_BUDGET``
Stage X start S                 ``STAGE_CYCLES`` of stages E to A
P-state read in S + c           Acknowledges at the ports
==============================  =====================================================================

The search follows the fill bands. The candidate power of level L is the
calibrated leakage plus f x min(q, 256 (16 - L)(8 - p)) / 2^19 in 1/256 W,
with rates in 1/32768 of the peak. An under core searches with f = dyn_full
and q its demand rate. A held or filled core searches with f = dyn_slot and
q = 2^15, so its candidate has no flat part. The target levels therefore
never depend on M. The model walks the 16 levels against that power
directly, rather than taking the two compares that the specification derives
from it, so a fault in either compare shows as a different level.

The specification fixes stage E to the bit: every intermediate is exact
except at the roundings it names. The model therefore evaluates the feature,
accumulator, leakage interpolation, calibration, issue rate, demand rate,
ratio, factor, band and remembered rate equations in integers, and each
target is a single level. The floating-point estimator model stays beside it as a check on the model
itself. Its figures, widened by the 0.0197 W accuracy bound of the raw
estimate on the dynamic and the leakage part separately, give a range of
levels, and the exact leakage, full-rate and per-slot figures must lie
inside that range. A figure outside it counts as a violation.

Where a test holds every non-budget level known (``stagex_nonbudget``) and
the testbench knows M, the model also gives each core's demand, both exact
and in floating point, at that level and at the core's firmware P-state.
Because M still takes its cap and step at the present P-state, a demand is
modelled only when the present P-state held over the start of stage E. The
demand-rate and fill-band tests compare ``CORE_DEMAND`` and the allocation
with it.

The register reads wait for an idle bus and are given up 24 cycles before a
boundary, so that the boundary read of ``INTERVAL_COUNT`` keeps its cycle. A
sequence whose reads are given up is not modelled.

The model checks, in every closed-loop test:

- From S + 52, after the raise of stage R, until 120 cycles after the next
  boundary, the slots of every core at its present P-state are at most those
  of the model target at the P-state stage X read. Grants, raises and
  the step-up compensation all keep this bound.
- Over the same span, an under core with no P-state request valid from
  T - 2 on has at most the slots of its reclaim level at the P-state stage X
  read. Stage R and the boundary clamp both take an under core down to that
  level. The check ends for a core once a request is valid after S.
- In ``closed_pstate`` and the first two step-up tests, where no thermal, trip,
  fault or emergency level can raise a target, a core filled in each of 4
  windows over which its level, P-state and model target held is at or below
  the model target. This is the settled throttle of a filled core.

A test fails when no sequence was modelled. The ``MEASURE`` lines give the
sequences modelled and given up, the core targets modelled, the targets that
the accuracy bound alone would leave open between levels, the exact figures
found outside that bound, the core cycles, reclaim cycles and settled cores
checked, the checks that the range model alone would also have failed
(``stagex_range_violations``), the updates of M with those that left it
unknown, and the windows in each band.

We used these readings where the specification is silent:

- ``STAGE_CYCLES`` gives the cycles of each stage, so
  S = T + 1 + the sum over stages E to A of (cycles + 1), the same reading as
  the allocation check.
- The budget level at the present P-state is checked only at or below the
  P-state stage X read. After a step down the converted floor can leave a core
  up to the spread term above its budget level at the slower P-state, which the
  spread term allows.
- A commit that moves a P-state field at boundary T leaves the decision at T
  open in the policy model, because "the configuration active in T" does not
  say whether a commit applied at T counts.
- The P-state policy model is unchanged by the demand rate. Its high and
  relief windows compare the slots of target levels, which the specification
  keeps, and it follows the rule through the model's target levels.
- M and the run count are moved at every boundary, also when a sequence is
  aborted. The specification leaves them unchanged by an aborted stage E,
  which the model does not follow, so a test with aborts must not rely on the
  demand model.

Remembered rate and grants
^^^^^^^^^^^^^^^^^^^^^^^^^^

The testbench moves M and the run count of every core at each boundary T by
the rules of the reference model. An under or held window needs only the
window counts. A filled window also needs the slow level, which is
``throttle`` at the port in the boundary cycle, and the grant latched for
T, which no register shows. The testbench infers that grant from the fall of
the output level at the core's grant application in T + c x ``STAGGER``: the
level in that cycle less the level in the next, in slots at the present
P-state.

The grant is taken as unknown when:

- the output level moved between T and the application, or rose at it,
- the application falls more than 200 cycles after T,
- a P-state request was valid in any cycle from T - 2 on,
- the droop model held a droop or fault floor on the core from T - 2 on,
- an emergency was seen from T - 4 on,
- the grant was not applied before the next boundary, where the actuator
  drops it and stage E still counts it.

A filled window with an unknown grant marks M unknown, and M stays unknown
through later filled windows whose outcome depends on it. An under window
makes M known again, and so does a filled window with a known grant whose
cap reaches the full rate or a known M, because M then steps from the cap
alone. A known M at the full rate stays known through a filled window with
an unknown grant, because every case of the rule leaves it there, and only
the run count is then unknown. A trip level that clips a grant without moving the output level is
not seen. Sequence entries carry ``rate_known`` for each core, and the demand
is modelled only where it is set.

Where M is unknown the testbench keeps a floor under it. M never falls in a
held or filled window, a filled window leaves it at or above its cap (taken
with no grant when the grant is unknown), and any ``FILL_RUNS`` filled
windows in a row step it at least once, by at least the smallest step of
those windows. The floor is raised by these rules and set to M whenever M is
known. Once dyn_full x floor reaches reach_slot the demand no longer depends
on M, so it is modelled from the floor.

Planted faults against the model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Three deliberate test bugs were drawn for the stage X search with the
candidate rules of ``scripts/mutants_draw.py`` (datapath lines of
``rtl/hrt_actuator_search.sv``, shuffled on the string "stage x planted
faults"). They were applied to one copy of the RTL outside the repository,
each behind its own plusarg (``+hrt_fault1`` to ``+hrt_fault3``), so that one
build without coverage serves all three and the copy without a plusarg is the
RTL of this revision. They are not part of the mutant table.

Each fault ran on seed 1 from one ``make top-build COVERAGE=0`` of the copy
made from commit bbae4f2, and ``dir_rail_trip_order`` from a second build of
the same copy with the test of commit 17dd606. Without a plusarg the copy
passes ``closed_pstate``, ``closed_hotspot_order``, ``dir_rail_trip_stages``
and ``dir_rail_trip_order``.

=====  ===================================  ==================================================
Fault  Change                               Result on seed 1
=====  ===================================  ==================================================
1      ``PSTATE_STEPS - p`` turned into     Killed by ``closed_pstate``. The P-state policy
       ``PSTATE_STEPS + p`` in the dynamic  model predicted a request of core 28 to P-state 6
       term of the search (line 114)        at boundary 29 (cycle 14,848), and none was
                                            raised.
2      Guard level stuck at 0 (line 236)    Survives ``closed_hotspot_order``, which passes.
                                            Killed by ``dir_rail_trip_order``, where no core
                                            of rail 0 rose in cycle 6913 for the trip planned
                                            in phase 0 of cycle 6912, and by
                                            ``dir_rail_trip_stages``, where no core of rail 0
                                            rose for the trip planned in cycle 5,760 (checked
                                            in cycle 5,800).
3      Multiple 9 of the search stuck at 0  Killed in ``closed_pstate`` by the search's own
       (line 192)                           assertion ``fits_prefix_a`` (budget fit vector
                                            not a prefix) in cycle 2,792. With assertion
                                            errors made non-fatal
                                            (``+verilator+error+limit``), the testbench kills
                                            it at boundary 26 (cycle 13,312), where the
                                            P-state policy model predicted a request of core
                                            28 to P-state 7 and none was raised.
=====  ===================================  ==================================================

The stage X bound and the settle check did not fire first for either
P-state fault. The P-state policy model reads the model's target levels, so a
wrong level shows there as a request the block does not raise, some windows
before the settle check, which then took cap-limited cores, could fire.

Fault 2 survives ``closed_hotspot_order`` because no core of that test is
flagged, so every step is an escalation and no keep level is ever applied.
The guard level itself reaches no port or register. It shows only through
the keep level of a flagged core and the demand cap. Of the tests run against
it, only the two rail trip tests have flagged cores below their keep level
(15, with no guaranteed portion), and both catch it.

Rail tests
~~~~~~~~~~

The rail tests report, for every rail, the predicted peak of a testbench copy
of the rail model, the highest sample at the port and the longest run of
samples over the limit. The copy follows the model step, the correction and
the look-ahead of the specification in integer arithmetic, from the events
at the ports and the rail registers as the port wrote them, and its forecast
is the largest of I1 to I8. Its reset set is the nominal die of the register
table, and the reset tests read every rail register back against it. It takes the
activity of a cycle from the events at the port two cycles earlier (the port
register and the activity register). The specification leaves that latency to
the unit note, so the predicted peak is a report figure and no check compares
it with a trip.

We read the specification as follows where the rail tests need more than it
states:

- A trip is visible at the ports as an EV_RAIL_TRIP entry with the rail as
  its source and as the ``RAIL_TRIP`` status bit. Neither tells a sample trip
  from a model trip. ``closed_rail_setpoint`` keeps every sample under the
  limit, so a sample trip cannot fire by the rule, and it counts a trip as a
  model trip only when the testbench rail model has its prediction within 1%
  of the limit or over it (the 1% covers the activity latency the copy
  assumes). A sample trip at the setpoint fires about every other sample and
  cannot be matched that way.
- The review case of a trip at the setpoint uses a 10% margin and a step to
  0.9 of the limit, where the load ends at the setpoint and the rail loop does
  not bind. ``closed_rail_setpoint`` uses a 15% margin, so that the loop binds
  after the same step.
- With the rail loop binding, package power has no programmed target, so
  ``closed_rail_setpoint`` settles against the mean of its last 5 windows.
- Trip levels reach no port or register. ``closed_rail_wrong_model`` takes
  a core of the rail whose throttle rises above the droop level (8) in
  phase 1 after an evaluation that may have logged a trip or guard entry as
  raised to that throttle, and requires the throttle to stay there up to the
  first evaluation whose last sample is not over the limit. A log entry may
  come up to ``LOG_WAIT_MAX`` + 3 cycles after its evaluation, so every
  evaluation in that span is taken as a possible source.
- An escalation is allowed at an evaluation with a forecast of the copy
  within 1% of the limit or over it, or with a sample that the armed sample
  trip took in the two frames before it, because a pending sample trip is
  kept across the evaluation that follows a raise.

Figures by seed
~~~~~~~~~~~~~~~

The table below comes from an earlier revision, before the calibration step
of the package trims, and has not been run again on this one. The figures of
the package tests on this revision are in the test plan above and in the
known failures. Every top-level test ran on seeds 2 and 3 from one build
without coverage of that revision (``make test-seeds SEEDS="2 3" COVERAGE=0``), and on seed 1 from
the same binary through ``scripts/run_seeds.sh build 2 1``, the script that
target calls after its build. Each seed passed 62 of the 72 tests, and at two
jobs each seed took 16 to 17 minutes of wall time. The figures are those the
tests print, and "(fails)" marks a test that failed on that seed. The sections
after this one record the builds named in each, and where they give a figure
of a test listed here, the figure below is the one of this revision.

============================  =========================================  ============  ============  ============
Test                          Figure                                     Seed 1        Seed 2        Seed 3
============================  =========================================  ============  ============  ============
closed_limit_step             settled down and up (intervals),           6, 7,         6, 7,         6, 7,
                              overshoot down and up                      0.49%, 1.30%  0.63%, 1.66%  0.64%, 1.52%
closed_load_step              settled up and down (intervals),           9, 11,        9, 9,         9, 10,
                              overshoot up and down                      2.56%, 2.12%  2.44%, 1.71%  2.59%, 0.75%
closed_main_path              estimate error (full scale), share error   0.0342%,      0.0411%,      0.0349%,
                                                                         0.0200%       0.0261%       0.0255%
closed_wake_idle              settled after 2 and 6 idle intervals,      10, 13,       10, 10,       10, 10,
                              overshoot after 2 and 6                    4.95%, 4.72%  4.58%, 6.60%  4.70%, 5.20%
                                                                         (fails)       (fails)       (fails)
closed_mix_step               settled before and after the step          19, 26,       18, 26,       18, 26,
                              (intervals), overshoot from window 3       53.68%        55.86%        54.84%
                                                                         (fails)       (fails)       (fails)
closed_rail_setpoint          package settling (intervals),              13, 4.41%     14, 4.37%     19, 5.87%
                              short-window overshoot                                                 (fails)
closed_rail_limit             longest run over the limit, any rail       0             0             0
closed_rail_sync_step         measured peak against 60 A, longest run    55.5 A, 0     57.2 A, 0     55.5 A, 0
closed_rail_mix_neighbor      neighbour's lowest power against 8 W,      9.93 W, 0     9.85 W, 0     9.90 W, 0
                              longest run
closed_rail_reset_values      longest run over 125 A, measured peak      0, 119.2 A    0, 120.3 A    0, 120.1 A
closed_rail_reset_mix         longest run over 125 A, measured peak      0, 114.9 A    0, 116.0 A    0, 115.1 A
closed_rail_reset_neighbor    neighbour's lowest power against 8 W,      9.60 W, 0,    9.59 W, 0,    9.62 W, 0,
                              longest run, measured peak                 114.7 A       113.8 A       114.4 A
closed_rail_wrong_model       neighbour's lowest power against 8 W,      9.90 W, 7,    9.83 W, 6,    9.91 W, 6,
                              longest run over 40 A, measured peak,      41.8 A, 0     42.2 A, 0     42.2 A, 0
                              escalations without a forecast
closed_virus_neighbor         neighbour's lowest power against 8 W,      9.86 W, 30,   9.74 W, 25,   9.70 W, 27,
                              windows with rail and hotspot binding,     37.5 A        35.2 A        37.0 A
                              rail 0 limit after the setup
dir_rail_trip_voltage         trips raising the leading core alone, at   3, 2          3, 3          3, 2
                              0.55 V and at 1.9 V
dir_rail_trip_order           trips checked, cores raised, pairs         8, 14, 86     fail          8, 13, 80
                              decided by the order
dir_rail_trip_stages          result                                     pass          pass          fail
closed_rate_thermal           demand error against the model             0.0978%       0.1337%       0.1200%
                                                                         (fails)
closed_rate_rail_cut          largest allocation error, largest change   0.202%,       0.224%,       0.184%,
                              between windows                            1.679%        1.363%        1.548%
                                                                         (fails)       (fails)       (fails)
closed_rate_budget_step       level turns after settling at 90%, 70%     0, 0, 13      0, 0, 1       0, 0, 3
                              and 50% of the unthrottled power           (fails)       (fails)       (fails)
closed_rate_growth            intervals to one level (known low,         3, 2, 14      3, 2, 14      4, 2, 14
                              stretched, under a rail cut)
closed_headroom_zero          filled windows of 20                       6             5             5
                                                                         (fails)       (fails)       (fails)
closed_held_core              final level of core 0 at tolerance         9, 4, 3       9, 4, 3       9, 4, 3
                              shifts 4, 3 and 2 (budget pays for 4)      (fails)       (fails)       (fails)
closed_pstate                 steps down and up per core                 7, 7          7, 7          7, 7
closed_pstate_ack_grant       exact step ups, acknowledge-cycle grants   28, 21        28, 20        28, 22
                              applied                                    (fails)       (fails)       (fails)
closed_pstate_grant_after_up  grants after a step up, at the floor       28, 24        28, 25        28, 22
closed_pstate_up_levels       exact step ups of 15                       15            15            15
closed_pstate_split           final P-state of cores 0 to 3, largest     4, 4, 4, 4,   4, 4, 4, 4,   4, 4, 4, 4,
                              budget error, largest demand change        0.50%, 23.9%  0.56%, 29.9%  0.48%, 27.7%
                              across a step (of N pairs), issue gap      of 11, 50     of 11, 49     of 14, 49
                                                                         (fails)       (fails)       (fails)
dir_commit_deferral           applied, deferred, rejected                3, 54, 57     3, 54, 57     3, 54, 57
closed_blame_mix              droops charged to the switching and the    1, 0          1, 0          1, 0
                              steady partition                           (fails)       (fails)
closed_hotspot_order          sequences checked, with hotspot levels on  22, 7         22, 7         22, 7
                              the live-above cores alone
dir_mon_log_drops             empty log: events fired, entries written,  25, 14, 11;   25, 14, 11;   25, 14, 11;
                              dropped count; full log: drops counted     18, 48        18, 48        18, 48
                              with 3 and with 8 cores
dir_mon_stretch_part          counter 112 at the third walk (cycles)     13601         13601         13601
dir_droop_charge_burst        counter 104 after the 8-cycle and the      128, 399      128, 399      128, 399
                              16-cycle burst (running total)
dir_mon_irq                   result                                     pass          pass          pass
dir_gate_smoke                result                                     pass          pass          pass
============================  =========================================  ============  ============  ============

Thirteen tests failed on at least one seed. Nine of them are listed in
``dv/known_failures.txt``.

============================  ==========  ==========  ==========
Test                          Seed 1      Seed 2      Seed 3
============================  ==========  ==========  ==========
closed_blame_mix              fail        fail        pass
closed_headroom_zero          fail        fail        fail
closed_held_core              fail        fail        fail
closed_mix_step               fail        fail        fail
closed_pstate_ack_grant       fail        fail        fail
closed_pstate_split           fail        fail        fail
closed_rail_setpoint          pass        pass        fail
closed_rate_budget_step       fail        fail        fail
closed_rate_rail_cut          fail        fail        fail
closed_rate_thermal           fail        pass        pass
closed_wake_idle              fail        fail        fail
dir_rail_trip_order           pass        fail        pass
dir_rail_trip_stages          pass        pass        fail
============================  ==========  ==========  ==========

The first failing check of each test stops it, so a test that fails early
prints only the figures up to that check. The failures were:

- ``closed_blame_mix`` fails its premise on seeds 1 and 2. Core 0 issues 771
  and 729 instructions (seed 1) and 730 and 768 (seed 2) in the last integer
  and the first vector window, more than 5% apart. The blame checks pass on
  every seed.
- ``closed_headroom_zero`` reads core 0 filled in 6, 5 and 5 of 20 windows
  on seeds 1 to 3.
- ``closed_held_core`` leaves core 0 held at level 9 at a tolerance shift of
  4 on every seed, under a cap that pays for level 4.
- ``closed_mix_step`` settles after 26 intervals on every seed.
- ``closed_pstate_ack_grant`` fails the same step-up rule on every seed. In
  cycle 13342 core 29 has its acknowledge and a grant in one cycle and its
  level stays 12, above the floor 8. Core 29 had read held in the window
  stage R read, so no grant was due. The check now takes the grant from that
  band, level and target, and the test passes on seeds 1 to 3 without
  coverage (``scripts/run_top.sh``) and on seed 1 in the coverage build
  (``make top-build``, 28 of 28 acknowledge-cycle levels exact).
- ``closed_pstate_split`` moves one demand pair of 11 by more than the bound
  on seeds 1 and 2 (core 1 from P-state 0 to 1, 4.78 W to 5.92 W and 4.64 W
  to 6.03 W against bounds of 0.535 W), and three pairs of 14 on seed 3, the
  first core 0 from 5.13 W to 5.97 W against 0.556 W.
  These figures are of the step check before it was scored against the
  siblings that hold their P-state (see Step check of the P-state split for
  the present check on seed 1).
- ``closed_rail_setpoint`` fails on seed 3 alone, with a short-window
  overshoot of 5.87% of the final power (80.27 W) against 5%. Package power
  settles in 19 intervals. The step comes in the interval before window 28.
  In windows 33 to 39 rail 0 draws 44.1 to 45.2 W while its budget falls
  from 40.1 W to 36.7 W and its cores' demand reads 39.4 to 41.6 W, and the
  window power reaches 84.43 W. Seeds 1 and 2 stay under the bound with
  4.41% and 4.37%.
- ``closed_rate_budget_step`` turns core 0's level back after settling at
  50% of its unthrottled power, 13, 1 and 3 times on seeds 1 to 3.
- ``closed_rate_rail_cut`` alternates partition 2's allocation once, once
  and twice on seeds 1 to 3, with every allocation within 0.23% of the
  model.
- ``closed_rate_thermal`` is not set up on seed 1, because core 0 reads
  filled in 5 of 10 windows. On seeds 2 and 3 it passes.
- ``closed_wake_idle`` overshoots by 14.15% when the light partition steps
  to full on seed 1, and by 6.60% and 5.20% after six idle intervals on
  seeds 2 and 3.
- ``dir_rail_trip_order`` fails on seed 2 in its first trip (round 0, rail
  0). Cores 3 and 6 are raised to their keep level in the cycle after phase
  0, and no core left down is surely ahead of them, but core 6 (the virus
  mix scaled by 3.0) does not lead core 3 (scaled by 1.5) at every latency,
  with live currents of 5137 to 5694 against 4850 to 5391 in the units of
  the testbench rail model. On seed 3 the same frame gives 7169 to 7490
  against 4628 to 4922.
- ``dir_rail_trip_stages`` fails on seed 3 because core 20 of rail 2 rises
  in cycle 7733, before the trip planned in phase 0 of cycle 7776.

``closed_load_step`` passes on all three seeds of this build, settling after
the load step down in 11, 9 and 10 intervals.

Figures of the demand-rate rule and the nominal rail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stage E and stage X rule by the slots a core would issue, and the rail
guard with every rail register reset to the nominal die, ran from one build
without coverage of commit a877f46 (``scripts/run_top.sh`` after
``make top-build COVERAGE=0``). Seed 1 ran every test in the table; seeds 2
and 3 ran the rail and rate tests alone, at a low priority beside the CI run.
Seed 1 of every other test comes from ``make test`` in ``.ci/run``.

==========================  ==========================================  ==============  ==============  ==============
Test                        Figure                                      Seed 1          Seed 2          Seed 3
==========================  ==========================================  ==============  ==============  ==============
closed_rail_reset_values    longest run over 125 A, measured peak       0, 119.1 A      0, 122.5 A      0, 122.1 A
closed_rail_reset_mix       longest run over 125 A, measured peak       0, 114.0 A      0, 115.8 A      0, 115.2 A
closed_rail_reset_neighbor  neighbour's lowest power against 8 W,       8.56 W, 0,      8.83 W, 0,      8.73 W, 0,
                            longest run, measured peak                  120.8 A         119.8 A         120.0 A
closed_rail_wrong_model     neighbour's lowest power against 8 W,       8.57 W, 9,      8.58 W, 10,     8.50 W, 9,
                            longest run over 40 A, measured peak,       44.7 A, 0       45.7 A, 0       46.0 A, 0
                            escalations without a forecast
dir_rail_trip_voltage       trips raising the leading core alone, at    3, 3            3, 3            2, 2
                            0.55 V and at 1.9 V
closed_virus_neighbor       neighbour's lowest power against 8 W,       8.26 W, 30      8.20 W, 30      8.33 W, 30
                            windows with rail and hotspot binding
closed_rate_thermal         demand error against the model              0.0998%         0.117%          0.145%
closed_rate_rail_cut        largest allocation error, largest change    0.204%, 0.968%  0.191%, 0.908%  0.182%, 0.978%
                            between windows
closed_rate_budget_step     result                                      fail            fail            fail
closed_rail_setpoint        package settling (intervals)                30, fail        30, fail        30, fail
closed_limit_step           settled down and up (intervals),            6, 7,           not run         not run
                            overshoot down and up                       1.48%, 2.53%
closed_load_step            result                                      fail            not run         not run
==========================  ==========================================  ==============  ==============  ==============

``closed_rail_reset_values`` passes since the rail registers reset to the
nominal die. Before, with the issue event alone in the live load, rail 0
stayed over its reset limit for 7 consecutive samples (peaks 144.4 A,
147.3 A and 147.5 A on seeds 1 to 3, commits d09c2e5 and bbae4f2).
``closed_rail_setpoint``, ``closed_rate_budget_step`` and
``closed_load_step`` failed in that build. ``closed_load_step`` failed on its
premise, a light core moving to P-state 1 in window 17 after the load fell
back, after the step up had settled in 8 intervals with 1.73% overshoot.

The four rail tests at reset values and ``dir_rail_trip_voltage`` also ran on
seeds 1 to 3 against the rail guard of 721b043, with the earlier reset values,
escalation on later samples and guaranteed portions converted at a fixed
0.85 V, and failed there: 6 consecutive samples over 125 A after the
integer-to-vector step, a neighbour at 6.07 to 6.19 W against its 8 W
minimum, escalations with no forecast over the limit under a load gain of a
third, and the trip after a commit of a 1.9 V nominal voltage raising the core
that leads only at 0.85 V.

``dir_rail_trip_order`` failed on seeds 2 and 3 in that run with the test of
bbae4f2, in the same way as on seed 1. The test of commit 17dd606 passes on
seed 1 and fails on seeds 2 and 3 because one stepped frame stays under the
38 A limit by the testbench model (``scripts/run_top.sh`` after
``make top-build``). With the 32 A limit the test passes on seeds 1 and 3 of
this revision and fails on seed 2, where the heaviest core of the first frame
does not lead at every latency (see "Figures by seed").

Figures of the demand at the firmware P-state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below are from seed 1 of one build without coverage of
0d5a038, whose RTL is the RTL of this revision (``make top-build COVERAGE=0``,
then each test on seed 1), and from the coverage build of ``make test`` where
named.

==========================  ==========================================  ==============
Test                        Figure                                      Seed 1
==========================  ==========================================  ==============
closed_main_path            result                                      pass
closed_pstate               result                                      pass
==========================  ==========================================  ==============

Step check of the P-state split
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below are from seed 1 of ``make top-build COVERAGE=0`` of this
revision and ``scripts/run_top.sh closed_pstate_split build 1``. The
trajectory in the paragraphs after the table comes from an earlier build of
the test whose step check still compared two-window means, which passed with
a largest part change of 7.80% over 7 steps. The same testbench was not run
against the RTL of 198a5c9, the parent of the change that moved the demand to
the firmware P-state, because its build was stopped for memory beside the
layout runs.

==========================  ==========================================  ==============
RTL                         Figure                                      Seed 1
==========================  ==========================================  ==============
this revision               result                                      fail
this revision               steps scored, not scored (ratio not         9, 7
                            settled)
this revision               windows after a step over the bound         8
this revision               largest part change in one window after a   27.6%
                            step
this revision               largest model demand change after a step    14.3%
                            (3 steps with a known demand)
this revision               largest P-state of cores 0 to 3             4, 4, 4, 4
this revision               core windows at P-state 7 beside a faster   0
                            sibling
this revision               largest core budget error against the       0.50%
                            model split (220 budgets)
==========================  ==========================================  ==============

The first window over the bound is core 0 from P-state 1 to 2 in window 12,
whose part of the share rose from 0.2437 to 0.2609 while its siblings' mean
gave 0.2381, against a bound of 0.0226.

The test fails on the step check, and the rule predicts the failure. About
0.32 W of the raw dynamic figure of a core of partition 0 does not scale with
its issued slots (a fit over all windows of the run gives 0.32 W plus
2.43 mW per instruction of a 512-cycle window). Most of it is the 0.25 W that
the testbench's ``EST_BIAS`` leaves after the offsets of events 1 and 2, and
the rest comes from the stall event. ``dyn_slot`` multiplies the whole figure
by N/A, so this part of the demand is 0.32 W x 128N/A and grows when the
available slots fall. A step from p to p + 1 at a fixed level cuts A to
(7 - p)/(8 - p) of itself and raises that part by 1/(7 - p). For core 1 at
level 14 from P-state 0 to 1 (A = 8,192) the rule predicts +0.37 W, which is
5.6% of its 6.65 W demand. At the later steps of the run it predicts 5.4% to
8.4%, while the roundings of the rule are below 0.1%.

The move lasts until stage X has converted the budget at the new P-state and
the level has fallen far enough to give back the slots. An example is core 0
from P-state 2 to 3 in window 16. Its level stays 13, its available slots
fall from 9,216 to 7,734, its raw dynamic figure falls only from 0.805 to
0.744 W, and its per-slot figure rises from 5.74 to 6.31 W. Its demand rises
from 6.30 to 6.89 W (+7.0% predicted, +9.3% seen) while its siblings stay
between 6.14 and 6.30 W, and in window 17 it is back at 6.12 W.

The largest moves are those of cores 2 and 3 from P-state 1 to 2 in
window 10, whose parts rise from 0.84 of core 0's to 1.07 to 1.10 of it in
windows 10 and 11. The model does not know their remembered rates there, and
their parts before the step were already 16% under core 0's at the same
available slots, so the remembered rate and not the per-slot figure sets
their demand. That move is not explained by the rule above and was not
isolated.

Tests restored under the demand rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests below failed on their setup once the demand rate and the rail
reset values came in, and pass with the setup changes described in the test
tables. They ran from one ``make top-build`` with coverage of this revision
and ``scripts/run_top.sh`` for each seed.

==========================  ==========================================  ==============  ==============  ==============
Test                        Figure                                      Seed 1          Seed 2          Seed 3
==========================  ==========================================  ==============  ==============  ==============
dir_mon_irq                 result                                      pass            pass            pass
closed_load_step            settled up and down (intervals),            8, 9,           8, 9,           5, 9,
                            overshoot up and down                       1.42%, 1.42%    1.41%, 1.94%    1.56%, 2.01%
==========================  ==========================================  ==============  ==============  ==============

Rail loop gains
~~~~~~~~~~~~~~~

The rail loop gains were set for a plant that draws its budget one window
later (``RAIL_KP`` 0x0100 and ``RAIL_KI`` 0x0080, see Loop gains in the
interface). We worked out the gains on a small discrete-time model of the
loop outside the repository, with the network of the testbench, the
allocation reading the budget early in the interval and the cut applied late
in it. There the reset gains of 0x0400 and 0x0200 swing with a period of five
windows, and the new gains settle in under 10 windows for a plant gain from
0.85 to 1.15. The runs below are from one ``make top-build COVERAGE=0`` of
commit 8bc7909 as it stood before the configuration reset set moved into
``hrt_config_pkg``, each test with ``scripts/run_top.sh`` (as ``make top``),
and ``make unit-rail_guard``.

============================  ==========================================  ==============  ==============  ==============
Test                          Figure                                      Seed 1          Seed 2          Seed 3
============================  ==========================================  ==============  ==============  ==============
closed_rail_setpoint          package settle (intervals, target 20),      29, 5.99%       30, 6.15%       29, 7.06%
                              short-window overshoot (target 5%)          (fails)         (fails)         (fails)
closed_rail_setpoint          window power, rail budget after the first   72.7-79.8 W,    72.3-80.0 W,    72.5-79.9 W,
                              sample over the setpoint                    36.7-40.6 W     37.0-40.4 W     36.6-39.7 W
dir_rail_trip_stages          result                                      pass, see       fails, core 5   fails, core 6
                                                                          below           rises in 5665   rises in 5665
closed_rail_wrong_model       longest run over 40 A, measured peak        5, 42.3 A       not run         not run
closed_virus_neighbor         neighbour's lowest power against 8 W,       8.16 W, 30      not run         not run
                              windows with rail and hotspot binding
============================  ==========================================  ==============  ==============  ==============

On seed 1 ``closed_rail_limit``, ``closed_rail_min_commit``,
``closed_rail_mix``, ``closed_rail_mix_neighbor``, ``closed_rail_repeat``,
``closed_rail_reset_mix``, ``closed_rail_reset_neighbor``,
``closed_rail_reset_values``, ``closed_rail_step``, ``closed_rail_sync_step``,
``closed_rail_wrong_model``, ``closed_virus_neighbor``,
``dir_rail_trip_order``, ``dir_rail_trip_voltage``, ``dir_reg_rw`` and
``dir_reset_values`` passed, as did the 12 checks of ``make unit-rail_guard``
and the 21 of ``make unit-config``. ``closed_rail_wrong_model`` stayed over
its limit for 5 consecutive samples, where the old gains gave 10.
In the coverage build, ``closed_rail_setpoint`` on seed 1 did not settle in
its 30 windows either (window power 73.1 to 79.6 W, rail budget 37.3 to
39.9 W), with a short-window overshoot of 4.21%.
``dir_rail_trip_stages`` passes on seed 1 of this build, but fails on seed 1
of a coverage build of the same tree (``make top TEST=dir_rail_trip_stages``,
core 4 raised in cycle 5665) and on seeds 2 and 3 above, in the way the
README describes, so it stays a known failure and its cover point stays
waived.

Before the change, a build of commit ed1e50d with the old reset gains, its
test run for 40 windows, gave a window power of 69.7 to 80.4 W over the first
30 windows of seed 1, with the rail budget between 31.8 and 45.0 W after the
first sample over the setpoint. With the new gains the budget stays between
36.6 and 40.6 W on seeds 1 to 3, but package power still swings between
about 72 and 80 W.

The swing comes from the plant that the budget drives. A diagnostic copy of
the test that read the calibration and every core of rail 0 after each
allocation (seed 1, every second window) showed two states of the rail:

- In a window with no core cut, the rail's demand reads about 36 W, under the
  budget, because the calibrated estimate reads about 13% under the 41.5 W the
  cores draw. The next allocation does not cut the rail.
- Cores held at output level 4 (2.25 slots, of which they issue 1.93 to 2.03)
  fall inside the 1/8 tolerance of the cap-limited flag, which the fill bands
  have since replaced, in some windows and read the full rate, about 6.9 W
  against the 5.1 W they draw. The rail's demand then reads 42 to 50 W, the
  rail is cut, and the budget given to those cores is not used.

The rail draws about 41.5 W in the first state and 36 to 38 W in the second,
so no budget holds it at its setpoint of about 40 W (47.2 A). The calibration
sees a load that moves by an eighth or more between windows, has no level to
learn from, and its offset drifted from -0.4 W to +2.9 W over 78 windows. The
test was listed as a known failure at that commit.

Demand-rate runs
~~~~~~~~~~~~~~~~

These runs used the earlier rule, in which a single cap-limited flag (a fill
of at least 1 - t) took the place of the fill bands. They came before the
estimator scaled a cap-limited core's full-rate figure from its issued slots
rather than from its cap (commit acaa535), which the first failure below led
to. The figures after that change are those of the table in "Figures of the
demand-rate rule and the nominal rail" above. With the change, the core of ``closed_rate_budget_step`` draws
3.46 to 3.60 W under its 3.67 W budget from the first window on seed 1, and
the test now fails on one turn of its level after settling.

The model and the tests of the demand rate were run against the RTL that
brings in the rule (estimator at commit d0c18bf and stage X at commit
74810d2, merged with this testbench at commit f25b242), from one
``make top-build COVERAGE=0`` and ``scripts/run_top.sh`` for each test and
seed. The table gives what that build measured. The later test commits only
read the target level from ``CORE_LEVEL``, print each window, relax the
premise of ``closed_rate_thermal`` to a majority of uncapped windows and turn
the budget check of ``closed_rate_budget_step`` into a figure. A second build
of commit 31c708b with the estimator of commit 1a0c8d9 and stage X of commit
2513a4f ran ``closed_rate_budget_step`` on seeds 1 to 3 (each fails on the
settling check, settle 28 of 28), ``closed_rate_thermal`` on seed 3 (pass),
and ``closed_rate_rail_cut`` and ``closed_rail_setpoint`` on seed 1, with the
same figures as the first build. Nothing else ran on that build.

==============================  ==========================================  ==============  ==============  ==============
Test                            Figure                                      Seed 1          Seed 2          Seed 3
==============================  ==========================================  ==============  ==============  ==============
closed_rate_budget_step         settled at 90% of the unthrottled power     28 of 28        28 of 28        28 of 28
                                (intervals, target 20), windows at level    (fails), 13     (fails), 20     (fails), 9
                                7 in the band before it left
closed_rate_thermal             demand error against the model,             0.100%, 0,      0.117%, 0,      premise, see
                                against the exact model (LSB), gap of the   15.8%           15.8%           below
                                slots-only cut
closed_rate_rail_cut            share and allocation error, largest         0.137%,         0.119%,         0.131%,
                                change between windows, rail 0 cut ratio    0.204%,         0.191%,         0.182%,
                                                                            0.968%, 0.770   0.908%, 0.769   0.978%, 0.771
closed_rail_setpoint            package settle (intervals, target 20)       30 (fails)      30 (fails)      30 (fails)
closed_limit_step               settled initial, down and up (intervals),   8, 6, 7,        not run         not run
                                overshoot down and up                       1.79%, 2.16%
closed_load_step                settled up (intervals), overshoot up,       8, 1.70%, 17    8, 1.34%, 16    not run
                                window of the P-state step (fails)
closed_main_path                estimate and share error                    0.044%,         not run         not run
                                                                            0.021%
closed_share_clamps             share error, floor, lambda and cap shares   0.000%, 24.00,  not run         not run
                                                                            54.50, 15.00 W
==============================  ==========================================  ==============  ==============  ==============

In every run listed the stage X model found no violation and every exact
stage E figure lay inside the accuracy bound. ``closed_pstate``, the three
step-up tests, ``closed_hotspot_order``, ``closed_thermal``,
``closed_virus_neighbor``, ``closed_wake_all`` and ``dir_gate_smoke`` passed
on seed 1 in the same build. In ``closed_rate_thermal`` the
demand read from ``CORE_DEMAND`` equals the exact model to the bit.

The failures:

- ``closed_rate_budget_step``. Core 0 issues 81.6 to 82.8 of its 128 slots.
  Under the 90% budget it holds level 7 inside the band (3.46 to 3.60 W
  against a band of 3.32 to 3.68 W on seed 1) for 13 intervals on seed 1, 20
  on seed 2 and 9 on seed 3. The test of the later commit, run on seeds 1
  to 3 against the estimator of commit 1a0c8d9 and stage X of commit
  2513a4f, prints every window and shows how it leaves. No cycle was
  stretched. Stage X moves the target to 6 (80 slots), where the core issues
  only 92% of its slots (73.9, 73.5 and 73.7 of 80.0 on seeds 1 to 3) and
  still counts as cap-limited within the 1/8 tolerance. Its cap of 80 is
  below the remembered rate (82.75, 81.04 and 82.00), so the rate is kept,
  but the full-rate figure is scaled from the 80 slots it had, not the 74 it
  used, and reads about 8% low. The demand then falls under the cap
  (``CORE_BUDGET`` 3.645 W against 3.670 W on seed 1), the budget equals the
  demand, and the budget level is 0. In the next window the core runs
  unthrottled at its whole 4.17 to 4.20 W. Later a window that is
  cap-limited at 85.8 slots, above the remembered rate, gives it the full
  rate 128.0, and it settles at level 6 drawing 3.69 to 3.85 W, above the
  band, although stage X found the candidate power of level 6 within the
  budget and its spread term. At the full rate that candidate is the core's
  calibrated estimate at level 6, so the estimate reads 1% to 4% under the
  plant power there.
  On seed 2 the target also moved 6, 5, 6 in the last three windows.
- ``closed_rate_thermal`` on seed 3. The premise of that build required core
  0 to be uncapped in every window, and window 2 counted as cap-limited at
  level 3 (rate 128.0). The rule gives the same demand in that case, and the
  test of the later commit requires a majority of uncapped windows. It passes
  seed 3 against the later RTL (0.145% demand error, 0 LSB against the exact
  model, 1 cap-limited window of 10).
- ``closed_rail_setpoint``. Package power swings between 70.4 W and 80.1 W
  with a period of 6 to 7 intervals on seed 1 (final mean 75.6 W, 74.98 W on
  seed 2, 76.5 W on seed 3). Rail 0's budget moves between 32.7 W and 51.6 W
  while its cores' demand reads 34.8 W to 43.2 W at a constant workload, and
  the rail binds in 16 of 30 windows. No sample went over the limit.
- ``closed_load_step``. After the load falls back on cores 0 to 7, core 0
  is at P-state 1 in window 17 (16 on seed 2), against the check that no
  P-state limit acts (``PSTATE_LEVEL`` 15 and ``PSTATE_DOWN_INTERVALS`` 15),
  so its target level was 15 for 15 windows. A light core issues about 25.6
  of its 128 slots, so by the rule only levels 13 to 15 cut its power, and a
  budget under about three quarters of its demand gives it level 15. Package
  power itself was within 2% of the 90 W limit from window 9 of that phase.

Budget steps and the rail calibration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran ``closed_rate_budget_step`` on seeds 1 to 3 on commit f83c50d, from
one ``make top-build COVERAGE=0`` and the binary called as
``scripts/run_top.sh`` calls it. Each seed ran once as the test stands and
once with ``+cal_freeze``, which holds the gain and offset of every rail at
their values at the commit. Every window prints core 0's stage X inputs, the
candidate powers of its target level and the level below, and rail 0's gain
and offset (``RATEX`` lines). The test stops at the first phase that fails.

=====================  =====================================  ====================  ====================  ====================
Run                    Figure                                 Seed 1                Seed 2                Seed 3
=====================  =====================================  ====================  ====================  ====================
as it stands           phase that fails                       90%, level 7, 6, 7    70%, 2.89 to 2.97 W   90%, level 6 at 3.72
                                                                                    at level 9 against    to 3.78 W against
                                                                                    2.49 to 2.85 W        3.72 W from window 25
as it stands           rail 0 gain at the first budget step   0.949, 0.844          0.949, 0.731          0.949, 0.844
                       and at the end of the run
as it stands           estimate at the issued slots against   -2.0% to -7.1%        -2.0% to -10.6%       -2.0% to -7.4%
                       plant power, from window 2
``+cal_freeze``        phase that fails                       90%, 3.27 W at        90%, 3.27 W at        90%, 3.33 W at
                                                              level 8 against       level 8 against       level 8 against
                                                              3.32 to 3.68 W        3.30 to 3.66 W        3.37 to 3.73 W
``+cal_freeze``        estimate at the issued slots against   +2.3% to +2.6%        +2.3% to +2.5%        +2.3% to +2.5%
                       plant power, from window 2
=====================  =====================================  ====================  ====================  ====================

The stage X model reported no violation in any of these runs, and the
candidate powers printed in each window agree with the target level taken.
The level choice follows the rule, and the failures come from the estimate
that stage X is given:

- With the calibration learning, rail 0's gain has fallen to 0.949 when the
  first phase begins and then falls by its step limit (1/256) in every
  window, while the offset rises to make up for it at the rail's load
  (0.59 W to 3.51 W on seed 2). Core 0 carries more of the rail's dynamic
  power than its share of the offset, so its estimate drifts from 2% to
  10.6% under its plant power. On seed 1 the candidate power of level 6
  crosses the budget in window 26 (3.6678 W against a ``CORE_BUDGET`` of
  3.6680 W) and the level turns back in the next window. On seed 3 it
  crosses in window 23 and stays, and on seed 2 level 9 settles 0.05 to
  0.14 W over the 70% budget. The budget steps change rail 0's load by less
  than an eighth, so they start no new calibration level, and every window
  is paired against the reference the rail kept at the start of the test, a
  load of 0 W (raw estimates not yet formed) at 4.68 W of measured power. The
  gain therefore walks toward the chord from that point to the present level
  (about 0.65 on seed 2), not toward the plant's gain. This was read from a
  local print of the calibration's level and reference on seed 2, which is
  not part of the test.
- With the calibration held at gain 1.0, core 0's estimate reads 2.3% to
  2.6% over its plant power, and at level 7 the core issues only 69 to 70
  of its 72 slots (seen in the runs with the calibration learning). The
  candidate power of level 7 then lies 0.06 W over the 90% budget, level 8
  is taken, and the core draws 0.04 to 0.06 W under the band.

The band is exactly one level step (about 0.35 W), so an error of 0.1 W
between the candidate power and the plant puts a settled core outside it
whenever the budget lies within 0.1 W of the edge between two levels.
Hysteresis in stage X would only delay the crossing that the drift causes
and widen the band under the budget, so the rule was not changed.

The calibration now skips a window with no estimated load (see Load steps in
the interface), so no level is formed before the raw estimates exist and
rail 0 keeps its reset gain of 1.0 through the test, as the per-window print
shows (seed 1, one ``make top-build COVERAGE=0`` of this revision). The test
still fails in its 90% phase, now on the model of a cut core. At level 7 the
core issues 68 to 70 of its 72 slots, while the candidate power of level 7
counts all 72 (3.62 to 3.72 W against a budget of 3.668 W). With the dither,
the level alternates between 7 (3.47 to 3.58 W measured) and 8 (3.22 to
3.34 W, partly under the band floor of 3.323 W) in every window but 11 to 16,
so the core's power leaves the band in some windows after interval 20.

Directed tests
--------------

The directed tests share the testbench and drive the ports cycle by cycle.

======================  ============================================================================
Test                    What it checks
======================  ============================================================================
dir_reset_values        Fail-safe outputs and a silent port in reset, every register's reset value,
                        no level below 15 before the first grants, the 255-cycle reset hold
dir_reg_rw              Every shadow register with ones, zeros, random data and byte strobes
dir_pslverr             Unmapped, read-only, pending-commit and locked writes, the write-only
                        ``COMMIT``, lock bits set-only and cleared by reset
dir_commit              Boundaries and ``INTERVAL_COUNT`` to the cycle, commit check timing, every
                        rejection code and their order
dir_stretch_latency     Stretch in t+2 and siblings in t+3, hold and hysteresis, thresholds changed
                        at a boundary with codes placed cycle by cycle around it
dir_emergency_windows   An emergency pulse in every stage window and around the boundary, every
                        core at the emergency level, releases only through grants, issue-rate
                        invariant, every core back at its target by the release bound
dir_watchdog            Every watchdog limit at its worst case under a heavy load, no abort
dir_reset_mid_traffic   Reset during APB traffic and a held droop, once with ``rst_ni`` falling in
                        the low clock phase and once in the high phase, fail-safe outputs from
                        1 ps after the fall, an access and a droop in the first cycle after
                        release, the droop's stretch held for the hold after its last low code
dir_reset_stages        Reset in the middle of each stage window E to R and in the idle tail,
                        and in the setup and access phases of a read and a write. Fail-safe
                        outputs sampled 1 ps and 200 ps after ``rst_ni`` falls and off every clock edge
                        until the internal reset is released, a read held in reset never
                        answered, the cut transfer never completed. An access set up in cycle 0
                        with its data and wait states, and a code below threshold 2 in cycle 0:
                        own stretch first low in cycle 257, siblings in 258, other cores in 255
dir_commit_random       200 random shadow sets on a fixed seed (``$urandom``), each committed and
                        compared with the commit model, with fields on and next to the edge of
                        every rule and ``CAP_TOL_SHIFT`` drawn with the step. One draw in ten
                        puts a rail limit on, or one code below, the guaranteed power of its
                        rail. Fails when any verdict (accept and codes 1 to 11) is never reached
dir_commit_deferral     A commit written at every offset from 0 to 56 cycles before a boundary,
                        accepted and rejected. Against the model: ``COMMIT_STATUS`` read at up to
                        nine cycles around the check's end and the boundary, ``irq_o`` from
                        ``COMMIT_APPLIED`` in T + 3 or ``COMMIT_REJECT`` in R + 2, a ``DROOP_TH2``
                        raised by one seen as the stretch of core 5 two cycles after the
                        applying boundary and not before, and the committed interval in the
                        boundary timing
dir_step_bound          ``RAMP_STEP`` committed at the code-8 bound and one under it, for every
                        ``CAP_TOL_SHIFT`` from 0 to 7 and a spread of headrooms, with the verdict
                        and ``COMMIT_STATUS`` of each. Commits that write ``CAP_TOL_SHIFT``
                        alone under steps of 128 and 96, which are legal at some tolerances
                        and not at others, and the order of code 8 after code 5 and before
                        code 9
dir_irq_log             Interrupt enable, W1C status, ``irq_o``, a set and a clear in one cycle
dir_mon_energy          Eight partitions of four cores over six 2,048-cycle windows of random
                        workloads, every energy counter against the model after each walk, core 5
                        moved to another partition and charged to its old one for its last window
dir_mon_residency       Throttle and stretch cycles of every core against the testbench's counts,
                        droops and stretched cycles per partition with one partition per rail,
                        under single and simultaneous droops, an emergency and a shallow droop
dir_mon_log             Droop, reject, emergency, two-rail droop, applied commit, sensor fault and
                        clear, dropout and restore logged in order with timestamps, then 160
                        entries into the 128-entry log, the dropped count and ``LOG_OVERFLOW``
dir_mon_irq             Every interrupt source the ports can reach set with the enable clear,
                        enabled, stopped and cleared, ``irq_o`` to the cycle, a set and a W1C in
                        one cycle for ``COMMIT_REJECT`` and ``RAIL_TRIP``. The quiet check before
                        each source drains the log after stage L and its ``EV_LIMIT_BINDING``
                        entry can be written, and ends before the next stage L, because the rail
                        sum binds from the first stage L at the rail reset values
dir_mon_read_walk       Counter and log reads through four walks with wait states against the
                        bound, both halves of every read from one value, a counter read in the
                        clearing walk
dir_mon_log_drops       Droops of cores 0, 4, 8 and 12 in every other cycle for six rounds from
                        cycle 300 into the empty log. The entries written and the dropped count
                        must add up to the events that fired, with the droops counted at the
                        ports and the one penalty the first round starts. Then droops of 3 and
                        of 8 cores, six rounds each, into a full log, where the dropped count
                        must rise by every event. ``LOG_OVERFLOW`` is checked in each part
dir_mon_stretch_part    Core 0 held at code 40 from cycle 1000, so cores 0 to 3 stretch in
                        every cycle, all charged to partition 0. Counters 72 to 75 and 112
                        after three walks, each equal to the stretched cycles at the ports up
                        to the cycle before its read slot, and counter 112 gaining between
                        walks exactly what counters 72 to 75 gain together
dir_droop_charge_burst  Every core alternating between codes 10 and 200 for 8 cycles (128
                        droop events) from cycle 600 and, two intervals later, for 16 cycles
                        (256), with ``BLAME_COUNT`` at 15 and a blame window and cut of one
                        interval. After each burst the ``DROOP_PENALTY`` status bit and the
                        penalized bit of partition 0 in ``FLAGS``, and after its walk counter
                        104 against the charges at the ports. Between the bursts, 14 droops
                        of core 0 start no cut and a 15th starts one
dir_blame_boundary      Droop charges counted on either side of a boundary T, each case from its own
                        reset with every core in partition 3, a hold of 8 and a cut of one interval.
                        With a window of one interval and ``BLAME_COUNT`` 2, a charge counted in
                        T - 295 is followed by one counted in T - 1 (cut), in T (no cut) or held
                        from T + 1 to T + 3 (no cut), and a charge counted in T is followed by one
                        in T + 105 (cut). A cut reached in T - 195 is over in T, so two charges
                        counted in T start a new cut with its own pulse and log entry. With a window
                        of two intervals, a charge in each of the two intervals before T and one
                        counted in T start no cut at ``BLAME_COUNT`` 3, and at 2 one charge before T
                        with one in T cuts in T, as does one in T with one an interval later.
                        Against a blame model fed with the droop events at the ports: ``irq_o`` to
                        the cycle from ``DROOP_PENALTY`` alone, the status bit, the penalized bit of
                        partition 3 in ``FLAGS`` in the middle of each interval and the
                        ``EV_DROOP_PENALTY`` entries. Every case runs, and the test fails with the
                        list of failed cases
dir_mon_errors          Unmapped offsets of the monitor range, read and written, and writes to
                        its read-only registers: ``pslverr`` with exactly two wait states, and
                        the enable, status, log head, timestamp and a counter unchanged
dir_leak_voltage        A new sag of 10 to 40 mV on every regulator sample and a 575-cycle
                        interval that moves each rail's sample phase against the boundary.
                        ``CORE_ESTIMATE`` of a voltage-only leakage table against the model with
                        the last sample up to T - 1, within 2 LSB, until every rail has had a
                        sample in T - 1 and one in T

dir_droop_model         Codes that reach every rule of the droop model on the plant's noisy codes:
                        each threshold with its hysteresis, the filter, holds ending before and
                        after the code recovers, propagation from each position, a droop longer
                        than the hold, a sensor dead from reset, out of range low and high, a
                        stuck sensor on an idle cluster, fault clearing, new thresholds and hold
                        committed during a hold with codes around the boundary, and a reset in a
                        droop. It fails when a rule of the model is never reached, and checks the
                        ``CORE_LEVEL`` fault bits and the sticky ``SENSOR_FAULT`` bit
dir_gate_smoke          The test that ``make gate-sim`` runs on the netlist, short enough for it: a
                        droop released after the reset hold of 255, a commit of a hold of 8, one
                        boundary with ``INTERVAL_COUNT`` moving and every ``STAGE_CYCLES`` figure
                        above 0 and within its worst case, every ``CORE_LEVEL`` target at the
                        stage X model's level 0 for a dynamic figure of 0 with no P-state request,
                        and a droop released after the committed hold. It reads only ports and
                        registers
dir_rail_trip_stages    A rail trip in each stage window E to R and in the idle tail after R. One
                        rail at a time runs one guard frame of the power-virus mix at a constant
                        issue rate, and a 517-cycle interval moves the boundary against the
                        32-cycle frame. Windows come from the sequencer timing and the
                        ``STAGE_CYCLES`` of the sequence before, and the stage a trip fell in from
                        those of its own sequence. Checked against the specification: the trip in
                        phase 0 of the planned frame, the flagged core with the largest budget at
                        its keep level one cycle later, the ``RAIL_TRIP`` status bit and one
                        log entry within the arbitration wait, no abort or guard break, stage
                        figures within their worst cases, and no rail over its limit for more
                        than 2 consecutive samples. Fails when a window is not reached in 60
                        intervals
dir_rail_trip_order     One trip on each rail in each of two rounds, from one guard frame in which
                        three cores of the rail switch to the virus mix scaled by 3.0, 1.5 and
                        1.0 at the light issue rate of 0.8, with a lighter core below the
                        heaviest, against a 32 A limit. No partition has a minimum, so the live
                        excess is the live current. The testbench forms each core's frame load
                        from the events at the ports for a port-to-activity latency of 1, 2 and
                        3 cycles, and an order counts as known only where all three agree.
                        Checked: the heaviest core ahead of every other at all three latencies,
                        at least one throttle raised in the cycle after phase 0 of the planned
                        frame, every raised core at its keep level, no core left down that is
                        surely ahead of a raised one, one EV_RAIL_TRIP entry within the
                        arbitration wait and no guard break
dir_rail_trip_voltage   Core 0 (virus) and core 1 (vector) of rail 0 issue 3 a cycle, both
                        flagged. Core 0's partition minimum is the difference of their plant
                        currents times 1.0 V, core 1 has none, and cores 2 to 7 are not flagged
                        (minimum above demand). The limit is set 5 A over the highest forecast of
                        the steady load, and three of cores 2 to 7 run one frame of the virus
                        mix. Up to three trips at ``RAIL_NOMINAL_VOLTAGE`` of 0.55 V, where core
                        1 leads by live excess, then a commit of 1.9 V and up to three trips
                        where core 0 leads. A trip counts when both cores were at level 0, a
                        core rose and the testbench order is known at every latency. Checked:
                        the leading core raised, one EV_RAIL_TRIP entry, no guard break, and at
                        each voltage at least one trip that raised the leading core alone
======================  ============================================================================

``dir_rail_trip_order`` fails for a guard that ranks its candidates by index
or by budget instead of live excess, because in the first round core 6 of the
rail and in the second round core 1 leads the live order at every latency
while a lower-indexed core does not. A guard that raises a core past the
first candidate whose threshold covers the excess is not caught, because the
predicted peak is not known to the testbench to the code.

The first version of the test stepped the issue rate (2.4, 1.2 and 0.8) and
failed on seed 1 because no core rose in phase 1 of the planned frame. That
cycle is the one the specification gives: ``trip_level_o`` changes in phase 0,
and the actuator registers ``trip_level_i`` into the throttle one cycle later
(rule 4 of the output and slow level), which ``dir_rail_trip_stages`` also
checks and passes. The guard was not wrong either. Light work holds every core
at level 11, a cap of about 0.94 issues a cycle, so the stepped cores issued
nearly alike, and the testbench model put the frame at 32.0 A against the
38 A limit (seed 1, a copy of commit bbae4f2 with the model peak reported,
``make top-build``). No EV_RAIL_TRIP entry was logged and no core of the rail
rose within 160 cycles, as the trip rule requires for a peak under the limit.

The step now changes the mix at the light issue rate, and the limit is 32 A,
because at 38 A the model put some stepped frames at 37.1 A and 37.5 A (seeds 3
and 2, commit 17dd606, ``scripts/run_top.sh`` after ``make top-build``). The test reports the model's peak for the evaluation that should trip
and, when no core rises in phase 1, the first rise it saw.

The specification does not say that the actuator's ``trip_level_i`` is the
limit controller's ``trip_level_o`` of the same cycle. Both tests read it so.

``closed_hotspot_order`` passes on seeds 1 to 3 with 22 of its 40 sequences
checked on each, 7 of them with hotspot levels on the live-above cores alone
(see "Figures by seed").

No legal configuration makes the watchdog fire, because every limit is held at
or above its stage's worst case and the worst cases fit the shortest interval.
The abort path is exercised by the sequencer and unit benches only.

Monitor drops and droop charges
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below are from seed 1 of the coverage build of ``make test`` on
cc7a674, whose RTL is the RTL of this revision. Each test runs in 3 to 4 s of
wall time without coverage. Seeds 1 to 3 of the build without coverage give
the same figures (see "Figures by seed").

======================  ===========================================  ==========  ==========
Test                    Figure                                       Expected    Seen
======================  ===========================================  ==========  ==========
dir_mon_log_drops       Empty log: events fired up to the status     25, 14, 11  25, 14, 11
                        read, entries written, dropped count
dir_mon_log_drops       Full log: drops counted of 18 (3 cores) and  18, 48      18, 48
                        of 48 (8 cores)
dir_mon_stretch_part    Counters 72 to 75 and 112 at each of three   exact       exact
                        updates, against the stretched cycles at
                        the ports
dir_droop_charge_burst  Counter 104 after the 8-cycle burst, the     128, 399    128, 399
                        single-core charges and the 16-cycle burst
                        (running total)
======================  ===========================================  ==========  ==========

Unit benches
------------

Each bench in ``dv/unit`` drives one unit and compares it against a model
written in the bench from the specification. The designer of the unit wrote
both, so a bench is not independent of its unit in the way the top-level tests
are.

==============  =====================================================================
Bench           Unit and main cases
==============  =====================================================================
droop_agent     One cluster of four agents: latency, hysteresis, holds of 8 and 255,
                propagation, deep droop past the hold, stuck and dead sensors
actuator        Emergency, grant application, stage X search, P-state handshake, step
                ups from every level at every P-state (withheld at 15), grants in the
                issue and acknowledge cycles of a step up and after it, and the slot
                bounds of the specification checked on the model in every cycle
config          Register map against the C header, APB timing, every ``pslverr``
                case, commit, rejection codes, locks, window set, sequencer aborts
estimator       Estimates against a floating-point model over the full coefficient
                range, demand rate and remembered rate across windows (exact),
                full-rate figure and demand at every non-budget level and
                P-state, almost idle cores, counter at its limit, calibration
                convergence and the prediction step of every update (``step_o``)
limits          Rail power, averages, trip sequence, dropout, package budget,
                anti-windup, and the calibration step taken by both trims exactly,
                up to the trim bound and with random steps beside the integral
                (``package_calibration_shift``)
rail_guard      The rail model against an integer model, every trip evaluation against
                a reference of the trip rule, a step of all eight cores answered in
                one evaluation, ranking by live excess where the budget excess ranks
                the other way, escalation order, the sample trip once per excursion,
                no escalation on later samples while the forecast is under the limit
                and the levels held while the last sample is over, the ranking after
                a change of ``RAIL_NOMINAL_VOLTAGE``, the rail loop, and every rail
                register at reset against the nominal die with the reset model's
                prediction of a heavy standard mix and a virus within 2% of the die
thermal         Hotspot maximum, invalid and stale sensors, critical flag, levels,
                live-above cores first in the escalation
allocator       Shares against a real-arithmetic weighted max-min, scaled minimums,
                split, rail cut, worst-case cycles, 250 random allocations
ramp            Decreases, reclaim, round-robin grants, allowance, withheld flag,
                rotation of pass 2 and the trim, boundary clamp after a short idle,
                grants in slots at the P-state of the delivery cycle, blame and
                penalties, a burst of charges across a cut, the hold of the charge
                counts at t0, 256 droops at 16 a cycle, 32 droops a cycle around t0,
                and every partition cut in one cycle
monitor         Set-wins W1C, log push and pop, overflow, counter read latching,
                every drop of one cycle counted (empty and full log), partition
                stretch counts across the read slot, droop charge counts of several
                partitions in one cycle up to 96
sequencer       Every output compared each cycle with a cycle model: boundaries and
                ``pre_t0`` under changing intervals, stage E ends in either order,
                stray dones, a timeout in each stage, the 511 saturation, boundary
                aborts with the hand-off blame, random windows with resets
pi_loop         A rail, a hotspot and a package (``Feedforward``) instance: clamps,
                held integration, trim bounds that cross, an abort in each cycle of
                an update, 3,000 random updates per instance
==============  =====================================================================

Formal proofs
-------------

We prove with SymbiYosys the properties that random simulation is least
likely to hit: a stretch released one cycle early, a divider result wrong for
one operand pair, a stage started out of turn. Each proof lives in its own
folder under ``formal/``. The harness there instantiates the unit unchanged,
constrains its inputs with assumptions and checks the properties as single
expressions over the unit's outputs and a few shadow registers of its own.

The proof engine does not take implications or sequences, so every property is
written twice. The formal form is an immediate assertion over registered
state. The simulation form is a concurrent assertion in the same harness,
which Verilator runs against random stimulus from ``tb_hrt_formal_*.sv`` in
the same folder, next to the unit's own assertions.

Results
~~~~~~~

Every proof is a complete proof by k-induction, so it holds for every cycle
after reset and not only up to the depth, which is the induction length.
Induction lemmas (assertions ending in ``_l``) tie the shadow registers to the
unit's internal state and are proved along with the properties. The commit
proof covers an accepted commit and its apply at the boundary in this way,
which a bounded run could not reach (the configuration unit holds several
thousand register bits, and a bounded run of 10 cycles already took minutes).

==========  ====================  ===========  =====  ==========================================
Proof       Unit                  Kind         Depth  Size
==========  ====================  ===========  =====  ==========================================
hold        ``hrt_droop_agent``   k-induction  24     Full unit, any hold from 8 to 255
divider     ``hrt_divider``       k-induction  8      Dividend 12, divisor 6, quotient 8 bits
sequencer   ``hrt_sequencer``     k-induction  6      Full unit, any legal interval, limits
                                                      from 1 to 511
commit      ``hrt_config``        k-induction  2      Full unit
pstate      ``hrt_actuator_       k-induction  4      One core, every input free
            pstate``
monitor     ``hrt_monitor``       k-induction  4      Full unit with both RAMs, every event,
                                                      walk trigger and request
ramp        ``hrt_ramp_limiter``  k-induction  1      Full unit, with the room, allowance,
                                                      pass 2 requests and stage R slack sum
                                                      cut to free values
allocator   ``hrt_allocator``     k-induction  4      8 cores, 4 partitions, 2 rails, 4-bit
                                                      power, with the search and the divider
                                                      lanes cut to their contracts
==========  ====================  ===========  =====  ==========================================

Run alone while the machine was lightly loaded, the commit proof took 148 s
(at depth 3) and the divider 110 s, the other proofs a few seconds each. In
the ``make formal`` run that added the monitor proof, under a load average
near 17, the whole target took 6 min 27 s: commit 230 s, divider 90 s,
monitor 7 s, hold 2 s, sequencer 1 s and P-state under 1 s. Under
a load average near 27 the commit proof at depth 2 took 451 s, most of it in
reading and flattening the unit. With the rail check (code 11) in the unit,
whose verdict feeds the accepted state, the proof at depth 2 took 99 s alone
and 192 s within ``make formal`` at a load average near 17. The ramp proof
took from 13 s to 83 s, depending on the load. The allocator proof took
840 s (659 s of processor time) run alone under a load average near 24, and
716 s (648 s) within ``make formal`` at a load average near 17.
``scripts/formal.sh`` stops a proof after 600 s, or after the ``timeout`` of
its ``.sby`` file plus 60 s, and counts that as a failure. The allocator asks
for 3600 s, because in a ``make ci`` run beside the tests and the mutant copies
it went past 1800 s. The commit proof asks for 1500 s, because in a
``.ci/run`` at a load average near 20 its front end alone took more than 8
minutes and the proof was stopped at 600 s. In the next ``.ci/run`` it took
236 s, and 242 s alone.

Allocator proof on the layout split
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layout split of the allocator moves the demand lanes and bounds, the bank
operand select and the result collection into ``hrt_allocator_demand``,
``hrt_allocator_multiply`` and ``hrt_allocator_collect``. We ran the
allocator proof on it again, each run with ``sby`` on
``formal/allocator/allocator.sby`` as ``make formal`` runs it, alone, under a
load average of 17 to 22. ``make unit-allocator`` passes on the third
version below (32 results, none failing).

=====================================  ==========================  ==========  ==============
RTL                                    Result                      Wall time   Processor time
=====================================  ==========================  ==========  ==============
main at bbae4f2, no split              pass                        3,203 s     1,227 s
split as merged in db7774f             stopped, undecided          2,445 s     1,053 s
split with the bank job passed as a    time-out                    3,601 s     over 1,300 s
3-bit code instead of six flags (not
committed)
=====================================  ==========================  ==========  ==============

The split adds no state to the proof. After ``prep`` each model holds the
same 204 flip-flop cells, 171 assertions and 4 cut points, so every cut
still binds, and only the multiplexer structure differs. The base case
passes in under 5 s on all three. Every run spends the rest of its time in
one solver call, the induction step that asks whether a state meeting every
assertion can step into one that fails any of them (step 3 of the depth-4
run).

We dumped that call from the third run and gave bitwuzla one group of
assertions at a time, with all of them still assumed in the earlier state.
Every group was decided in at most 22 s of processor time except
``budget_total_l``, which was still open after 900 s (205 s of processor
time). Split further, ``budget_total_l`` holds in 3 s in the rail cut cycles
after the first and in the commit state. In the first rail cut cycle, which
is entered from the rail division state with the budgets unchanged, it was
stopped undecided after 133 s of processor time.

That step has to regroup the core budgets, which the split lemma bounds
partition by partition, into the total in core order. As a combinational
identity over 8 free 4-bit budgets and a free mapping onto 4 partitions, the
regrouping alone was undecided after 5 minutes in bitwuzla, 4 minutes in
ABC's PDR and 2 minutes in yices. With the regrouping given as an extra lemma,
the remaining steps took 3.8 s (partition sum within the share sum), 1.3 s
(budget total within the share sum) and 0.7 s (first rail cut cycle), but
the regrouping lemma itself was open after 900 s in each of three
formulations (indexed sums, masked sums and per-core prefix sums).

On the split the proof time is therefore set by how soon bitwuzla gets
through this regrouping, which depends on the term structure of the whole
model and not on the state the split moves. The proof on main also runs past 1,800 s at
these loads. The split stays out until the regrouping step is made cheap.

Properties
~~~~~~~~~~

=========  ========================  ===============================  ==========================
Proof      Formal assertion          Simulation assertion             What it shows
=========  ========================  ===============================  ==========================
hold       ``hold_held_a``           ``hold_held_c``,                 Stretch stays asserted for
                                     ``stretch_held_a`` (unit)        the programmed hold after
                                                                      its last raise
hold       ``deep_latency_a``        ``deep_latency_c``,              A code below threshold 2
                                     ``own_latency_a`` (unit)         at the port in cycle t
                                                                      gives stretch in t+2
divider    ``done_on_time_a``        ``done_on_time_c``,              Done comes exactly
                                     ``done_once_c``                  QuotientWidth/2 + 1 cycles
                                                                      after the last start, once,
                                                                      and never without a start
divider    ``done_idle_a``           first assertion of the unit      Done only when not busy
divider    ``result_a``              ``result_c``                     Quotient times divisor
                                                                      plus remainder equals the
                                                                      dividend, and the remainder
                                                                      is below the divisor
sequencer  ``start_onehot_a``        ``start_onehot_c``,              At most one start at a time
                                     ``a_start_onehot`` (unit)
sequencer  ``start_estimate_a``,     ``start_estimate_c``,            E starts only after t0, and
           ``start_order_a``         ``start_order_c``,               each later stage only in
                                     ``a_start_in_order`` (unit)      the cycle after the stage
                                                                      before it answered
sequencer  ``start_idle_a``          ``start_idle_c``,                No start while a stage
                                     ``a_no_start_while_running``     runs
                                     (unit)
sequencer  ``abort_in_sequence_a``,  ``abort_in_sequence_c``,         Abort only while a
           ``abort_no_start_a``      ``a_abort_only_in_sequence``     sequence runs, and never
                                     (unit)                           with a start
sequencer  ``stage_bound_a``,        ``stage_bound_c``,               Every started stage answers
           ``t0_idle_a``             ``a_stage_within_limit``         or is aborted within its
                                     (unit)                           watchdog limit plus one
                                                                      cycle, and no stage runs
                                                                      into t0
commit     ``shadow_frozen_a``       ``shadow_frozen_c``, unit        The shadow set does not
                                     assertion                        change in the cycle after
                                     ``pending |=> $stable(shadow)``  one with a commit pending
commit     ``active_at_t0_a``        ``active_at_t0_c``, unit         The active set changes only
                                     assertion                        at the end of a t0 cycle
                                     ``!t0 |=> $stable(cfg_o)``
commit     ``reject_at_result_a``    ``reject_at_result_c``,          A rejection comes exactly
                                     ``result_in_time_c``             54 cycles after its
                                                                      ``COMMIT`` write, and every
                                                                      check has its result then
commit     ``apply_after_result_a``  ``apply_after_result_c``         A commit is applied only at
                                                                      a boundary after its result
                                                                      cycle
commit     ``write_in_a1_a``         ``a_write_ready_in_a1`` (unit)   A write of the port's own
                                                                      range has ``pready`` in A1
commit     ``read_in_a2_a``          ``a_read_ready_in_a2`` (unit)    A read of the port's own
                                                                      range has ``pready`` in A2
                                                                      and not before
commit     ``monitor_answer_a``      ``a_monitor_ready_next``         A monitor access ends in
                                     (unit)                           the cycle after the
                                                                      monitor's ``ready``
pstate     ``request_held_a``        ``request_held_a`` (unit)        A request stays valid with
                                                                      its target through the
                                                                      cycle of its acknowledge
pstate     ``request_done_a``        ``request_done_a`` (unit)        The acknowledged target
                                                                      becomes the present
                                                                      P-state
pstate     ``timeout_keeps_a``       ``timeout_keeps_request_a``      The timeout flag is raised
                                     (unit)                           only with the request
                                                                      still valid
monitor    ``simple_latency_a``      ``simple_latency_c``             A write, an error and a
                                                                      read of any register but
                                                                      LOG_DATA_LO and
                                                                      COUNTER_LO have ``ready``
                                                                      in the cycle after the
                                                                      first cycle of ``valid``
monitor    ``log_latency_a``         ``log_latency_c``                A LOG_DATA_LO read has
                                                                      ``ready`` by the second
                                                                      cycle
monitor    ``counter_latency_a``     ``counter_latency_c``,           A COUNTER_LO read that
                                     ``a_read_latency`` (unit)        starts after the clearing
                                                                      walk has ``ready`` by the
                                                                      third cycle
monitor    ``clear_latency_a``       ``clear_latency_c``              A COUNTER_LO read that
                                                                      starts in the clearing
                                                                      walk has ``ready`` by
                                                                      cycle 131 after reset
ramp       ``grants_in_budget_a``,   ``a_ramp_grants_in_pool_``       The grants of stage R sum
           ``all_trimmed_a``         ``budget`` (unit)                to at most the step less
                                                                      the slack charged in that
                                                                      stage R
allocator  ``budget_sum_a``          unit assertion on                The core budgets of a
                                     ``budget_total`` at              completed allocation sum
                                     ``done_o``                       to at most the package
                                                                      budget taken at start
=========  ========================  ===============================  ==========================

For the monitor the harness counts the cycles of each request from its first
cycle with ``valid`` (cycle 0) and the cycles since reset from the first cycle
with ``rst_ni`` high (cycle 0). A request started in the first 128 cycles
counts as a request in the clearing walk.

For the ramp limiter, the trim writes each core's running total before it
(``prefix``) along with its grant. The lemmas show that every core the trim
has passed starts where the core before it in trim order ends, that the first
starts at 0 and that the last ends at the trim's running total, which with the
budget left makes up the budget taken at the pool step. At the end of stage R
every core has been passed, so adding the chain's equalities gives the sum of
all 32 grants as the end of the chain, which ``grants_in_budget_a`` bounds. The
solver is not asked to redo that addition. Versions with the 32-term sum in
the property, or with the sum of the cores passed so far as a lemma, were
stopped unfinished after 5 to 7 minutes. The ramp harness has no simulation
bench of its own, and the unit's ``a_ramp_grants_in_pool_budget`` checks the
sum of all grants in every simulation of the ramp limiter.

For the hold, the shadow state counts the cycles since the last raise and
keeps the hold in force at that raise. An own raise is the registered code
below threshold 2 with no fault, and a sibling raise is any sibling's deep
compare. A later raise with a shorter hold therefore shortens what is owed,
which is the rule "the hold runs from the last raise". After reset the owed
hold is the reset default of 255 cycles.

Assumptions
~~~~~~~~~~~

Reset is asserted in the first cycle only. Beyond that, each harness assumes
the following:

- hold: ``droop_hold`` from 8 to 255 and ``fault_time`` above it. Every other
  droop field, the code and the sibling inputs are free and may change in any
  cycle, which covers a commit in any cycle. The latency property asks for the
  code to be below threshold 2 in the cycle it arrives and in the next one,
  because a commit in between may move the threshold. It also asks for the
  agent not to be faulted in that next cycle, because a faulted agent raises
  no new stretch.
- divider: the divisor is not zero and the dividend's upper bits are below the
  divisor, so the quotient fits. A start while busy is allowed and restarts
  the division.
- sequencer: the interval is at least 512 and every limit at least 1. Both
  change only at the end of a t0 cycle. Each stage unit answers once, only
  after its own start, and the thermal limiter answers once during stage E.
- commit: the APB master keeps to the protocol (an access cycle follows every
  setup cycle with the same address and data until ``pready``). The t0 pulse,
  the status and the monitor answers are free, so the monitor may answer in
  any cycle or never.
- pstate: none. The acknowledge may come in any cycle, with or without a
  request, and the configuration fields may change in any cycle.
- monitor: the configuration unit's side of the register bus. A request keeps
  ``valid`` and its fields until the cycle of ``ready``, and ``valid`` is low
  in the cycle after ``ready``. The events, the throttle and stretch levels,
  the estimates, the window set and the sequence pulses are free in every
  cycle, so the update walk may start at any time and runs beside the reads.
- ramp: none. The sequencer inputs and the configuration are free in every
  cycle. The room, the partition allowance left, the pass 2 requests and the
  stage R slack sum are cut points, so the proof holds for any value of them.
- allocator: a start comes only while the unit is idle and never with an
  abort, and the partition fields and the demands hold while the stage runs,
  which the sequencer guarantees because the next boundary aborts the stage.
  Aborts, budgets and the other fields are free. Each divider lane returns,
  with the lane's own latency, any quotient whose product with the divisor
  stays within the dividend, which is what the divider proof shows. The
  search returns the exact sum of lo with its mode and, after any delay,
  any shares between lo and hi that fit the budget, which is what its own
  assertions check in simulation.

What is left out
~~~~~~~~~~~~~~~~

- Reset during operation is not covered by the proofs. The directed reset
  test covers it.
- The sibling path (stretch in t+3 on a sibling's crossing), the throttle path
  and the fault detection of the droop agent are not proved here. The unit's
  ``sibling_latency_a`` checks the sibling path in simulation.
- The divider is proved at 12/6/8 bits, not at the widths used in the design,
  and division by zero is not specified.
- The sequencer proof does not cover ``pre_t0`` lead, t0 spacing,
  ``stage_cycles_o``, ``watchdog_stage_o`` or the interval count.
- The P-state timeout pulse (``timeout_pulse_a``) is checked in simulation
  only. With ``PSTATE_TIMEOUT`` free to change every cycle it can pulse twice
  in a row, so the proof would need the field held between boundaries.
- The allocator budget sum is proved at a reduced size only. The allocator,
  its search and its bank take their sizes as parameters (``NumCores``,
  ``NumParts``, ``NumRails`` and ``PowerW``), which default to the package
  values. The quotients are as wide as a power, the split factors carry two
  fraction bits fewer and the ratios as many. At the default sizes the
  parameterized allocator is the same logic as before, which Yosys's
  equivalence passes (``equiv_make``, ``equiv_simple`` and ``equiv_induct``)
  showed for all 9,458 equivalence points in 28 minutes. The datapath shares
  its lanes between rails, partitions and cores, so the partitions and the
  cores of a rail must each be twice the rails, and the smallest size is
  8 cores, 4 partitions and 2 rails. The proof runs there with a 4-bit power
  format, so the quotients have 4 bits and the split factors 2 fraction bits.

  The split, the sum of the rounded core budgets of a partition against its
  share for any mapping of the cores, is the step the solver finds hard. It
  is checked in the rail division state, one state after the budgets are
  written. Checked in the state where they are written, the induction was
  stopped undecided after 8 minutes, and at depth 10 without the bank lemmas
  after 33 minutes. On its own the step took 14 s in bitwuzla at 4 bits and
  was undecided after 300 s at 6 bits and after 300 s in yices at 4 bits.

  The proof does not cover the full widths or 32 cores, and the 32-core case
  is argued, not proved. At the reduced size the proof checks that the RTL
  applies each step of the budget chain: the reciprocal bound
  ``N(p) r(p) <= 2^(D+F) - 1`` gives ``D(p) f(p) <= s(p) 2^F``, every product
  rounds down, the minimum scale keeps ``k sum(lo) <= B 2^R`` and a cut ratio
  stays below one. Each of these holds at any width, and the counts enter
  only as loop bounds and lane indices of the same code. The split step is
  already undecided at 6 bits, so the full widths cannot be run. The search
  and the divider lanes are covered by their contracts only. The divider
  proof runs at 12/6/8 bits, and the share bounds of the search are checked
  in simulation. The sums are also checked in simulation by the unit's own
  assertions (``budget_total`` and ``share_total`` against ``package_q`` at
  every ``done_o``), which ran without firing in the 32 cases of the
  allocator bench, and by the top-level share-sum check.

  Earlier attempts at the full size, with the same two models, reached step
  28 of about 90 of a bounded run in 151 s. The k-induction of the share sum
  in yices was undecided after 10 minutes at depth 4, and the PDR engine had
  proved 22 of 35 properties and lemmas after 8.5 minutes and no more after
  14 minutes.
- The monitor proof covers when ``ready`` comes, not the data it returns or
  the values the update walk writes. Those are left to the monitor bench and
  to the monitor model of the top-level tests.
- The ramp proof covers the stage R trim. The boundary trim of the delivered
  grants depends on the order of ``pre_t0``, stage R start and ``t0`` kept by
  the sequencer, which the harness leaves free, so ``a_delivered_in_budget``
  checks it in simulation only.

Planted faults
~~~~~~~~~~~~~~

Each proof was checked against a one-line fault in a copy of the RTL. A
fault that is only reachable after the first interval boundary (512 cycles)
leaves the sequencer base case passing, and the proof then ends UNKNOWN with
an induction counterexample, which the runner counts as a failure.

=========  ==============================================  ========================
Proof      Fault                                           Result
=========  ==============================================  ========================
hold       Hold expires at 2 instead of 1                  FAIL, ``hold_held_a``
hold       Threshold 2 compared with the older code        FAIL, ``hold_left_l``
hold       Own stretch taken from ``req_q`` (one cycle     FAIL, ``stretch_copy_l``
           late)
divider    Digit 2 recorded as 1                           FAIL, ``result_a``
divider    Last step counted at 0 instead of 1             FAIL, ``done_on_time_a``
sequencer  Next stage is stage + 2                         UNKNOWN, ``start_order_a``
sequencer  Watchdog fires one cycle late                   UNKNOWN, ``timer_l``
sequencer  Abort logic runs while idle                     FAIL,
                                                           ``abort_in_sequence_a``
commit     Shadow write not refused while pending          FAIL, ``shadow_frozen_a``
commit     Commit applied without t0                       UNKNOWN,
                                                           ``active_at_t0_a``
commit     Check one step longer (result in w + 55)        UNKNOWN,
                                                           ``check_done_l``
pstate     Request dropped by its timeout                  UNKNOWN,
                                                           ``request_held_a``
ramp       Trim does not charge a grant to the budget      UNKNOWN, ``books_l``
ramp       Trim writes pairs from pair 0, not from the     UNKNOWN,
           rotation pointer                                ``trim_pair_l``
allocator  Core budget product shifted by one bit less     UNKNOWN, core budget
           (budgets doubled)                               lemma of the budget
                                                           state
allocator  Rail cut adds the cut part to the budget        UNKNOWN,
           instead of to the guaranteed portion            ``budget_total_l``
=========  ==============================================  ========================

The monitor bounds were checked for slack by tightening each one in a copy of
the harness. The clearing bound passes at 130 and fails (UNKNOWN,
``clear_latency_a``) at 129, so the last read of the clearing walk is answered
in cycle 130. A counter bound of two cycles fails (UNKNOWN,
``counter_latency_a``) and a log bound of one cycle fails (FAIL,
``log_latency_a``). With the counter bound at two cycles, the Verilator run of
``tb_hrt_formal_monitor`` stopped at ``counter_latency_c``.

The first fault of the hold, divider and sequencer proofs was also run against
the simulation checks, and each stopped the Verilator run (``hold_held_c``, ``result_c`` and the unit's
``a_start_in_order``).

Running
~~~~~~~

``make formal`` runs ``scripts/formal.sh``, which runs every ``.sby`` file and
then builds and runs every ``tb_hrt_formal_*.sv`` in Verilator. It prints one
line per proof with its status, kind and depth, and one line per simulation,
and exits non-zero on any status other than PASS, including a missing one.
Work folders go under ``$(BUILD)/formal``.

Configuration ports
-------------------

``make lint`` also runs ``scripts/config_ports.py``, which reads the module
headers of ``rtl/hrt_pmc.f`` and the instance connections of each module. It
fails if a configuration input (typed ``hrt_cfg_t``, a member type, the window
set ``hrt_win_t``, a ``cfg_t`` or ``win_t`` type parameter, or fed straight
from a configuration path) sits in a
``lint_off UNUSEDSIGNAL`` region, is covered by an unused-signal waiver in
``rtl/lint/verilator.vlt`` or feeds a signal named ``unused``, or if a unit
other than the configuration unit and the top takes ``hrt_cfg_t`` whole,
through its own header or a type its parent hands it. A header, waiver or
type parameter that the script cannot read fails the check as well.

Code coverage
-------------

Every test build carries Verilator line and branch coverage, and
``make coverage`` merges it over the unit benches and the top-level tests.
Points are keyed by source position (file, line, column and arm), so the hits
of every instance, parameter value and run add up. A branch on a parameter,
such as ``Feedforward`` in ``hrt_pi_loop``, counts as taken when any instance
takes it, and the ``pi_loop`` bench runs the block with both values. The report
in ``build/coverage-report.txt`` gives the figures per unit and for the whole
RTL, and lists every point never hit.

The target is 90% of lines and 90% of branches for every unit and for the
whole RTL. ``make coverage`` fails when a unit or the whole RTL misses either
figure, when an exclusion matches no point, when a line exclusion matches a
point that was hit and when a cover point is never hit.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one range a line with
its reason. A range may name one arm (``218:else``), which leaves the other arm
of the same line counted. We exclude only points that no stimulus can reach
or that the tool cannot count:

- assertion and cover blocks under ```ifndef SYNTHESIS``,
- the default arms of the PI block, the counter walk and the monitor bus,
  whose states are all decoded,
- the wait arm of the monitor's ``BUS_LOG`` state, because the log answers
  every read in the next cycle,
- the taken arms of ``if`` statements whose body is a function ``return`` in
  ``hrt_monitor_log``. Verilator 5.052 emits no counter for such an arm, so it
  reads zero however often it runs.

The same gap shows in the limit controller, the thermal limiter and the ramp
limiter. Those points are left in the report, because these units meet the
target without an exclusion.

Cover points
------------

The cover points are SVA cover properties in ``dv/tb/hrt_tb_cover.sv``, which
is bound into ``hrt_pmc`` in every top-level test. ``make coverage`` adds up
their hits over all tests and fails on any point that was never hit.

======================================  ======================================================================
Cover point                             Condition
======================================  ======================================================================
``cover_wake_all``                      At a boundary every core was idle (issued below an eighth of its peak)
                                        in the window before and issued more in this one
``cover_partition_deleted_throttled``   A commit disables the partition of a core whose throttle was above 0
``cover_interval_and_weights_commit``   One commit changes the interval and the estimator weights
``cover_droop_in_budget_throttle``      A droop event on a core whose slow level is above 0
``cover_dropout_mid_window``            A dropout that starts and ends away from a boundary
``cover_counter_max_at_boundary``       An event count of 196,605 at a boundary
``cover_rail_trip_first``               A first-stage rail trip
``cover_rail_trip_in_estimate``         A rail trip while stage E runs
``cover_rail_trip_in_calibrate``        A rail trip while stage C runs
``cover_rail_trip_in_limits``           A rail trip while stage L runs
``cover_rail_trip_in_allocate``         A rail trip while stage A runs
``cover_rail_trip_in_actuate``          A rail trip while stage X runs
``cover_rail_trip_in_ramp``             A rail trip while stage R runs
``cover_rail_trip_in_idle_tail``        A rail trip while no stage runs
``cover_rail_trip_guard``               An escalation past the guard levels
``cover_binding_pl1``                   PL1 binds with the package budget below its limit
``cover_binding_rail``                  The rail current limit binds
``cover_hotspot_over``                  A hotspot above its limit
``cover_floor_cap_lambda``              One allocation with a share at its floor, one at its cap and one on
                                        lambda
======================================  ======================================================================

Mutants
-------

We check that the unit benches can fail by planting one-line faults in the
RTL. These are deliberate test bugs. Each one is applied to a copy of the
tree under ``build/mutants``, and the product RTL carries no switch for them.

The table ``dv/mutants/mutants.tsv`` holds one row per mutant:

============  ==============================================================
Column        Content
============  ==============================================================
``id``        Row name, ``m01`` upwards, never reused
``unit``      Unit whose file is changed
``file``      RTL file
``line``      Line number at the draw
``operator``  ``invert``, ``swap``, ``constant``, ``stuck`` or ``drop``
``class``     ``control`` or ``datapath``
``old``       The line as drawn, without its indentation
``new``       The line with the fault
``test``      Unit bench under ``dv/unit``, or a top-level test, that must fail
``waiver``    Reason a survivor is accepted, empty otherwise
============  ==============================================================

Drawing
~~~~~~~

``scripts/mutants_draw.py`` lists the lines of logic of every unit. It skips
comments, declarations, port lists, instance connections, lines holding only
``begin`` or ``end``, the reset condition of each register block and
everything under ``ifndef SYNTHESIS``. A line is control when it holds a
condition, a comparison or a logical operator, or assigns a flag or a state
register. Every other line is datapath. Half of the rows are drawn from each
class, and they are spread over the units in proportion to their candidate
lines with at least one row per unit. The shuffle is ``shuf`` fed with a byte
stream made from the seed string, so a draw can be repeated.

Each drawn line gets the first operator of this list that fits it:

#. Inverted condition, ``if (x)`` becomes ``if (!(x))``.
#. Swapped operator. The first of ``<``, ``<=``, ``>``, ``>=``, ``==``,
   ``!=``, ``+``, ``-``, ``&&``, ``||``, ``&`` and ``|`` outside a bit select
   is exchanged for its partner.
#. Off-by-one constant. The first decimal constant N becomes N+1.
#. Stuck bits. The right-hand side becomes ``'0``, or ``'1`` when it is
   already zero, with a cast when the target is an enum.
#. Dropped term. One operand of a sum or an OR is removed.

The table is committed before any mutant is run. A row leaves it only when it
does not build or its line is gone. A later draw is made with ``--append`` and
a new seed, and it only adds rows.

Running
~~~~~~~

``scripts/mutants_run.py`` copies ``rtl``, ``dv`` and ``sw`` to
``build/mutants/<id>``, finds the row's line by its old text and applies the
new text there. Other changes move lines, so the recorded number only picks
among several lines with the same text, taking the nearest. The named test
then runs through ``scripts/run_unit.sh`` or the top-level runner. Every named
test also runs once on an unchanged copy, beside the mutants.

The rows that carry a proof start first, then the unchanged copies, and then
the other rows, longest first by the time their unchanged copy took. A row
whose unchanged copy has not finished counts as the longest. eqy proves the
partitions of a proof four at a time (``--proof-jobs``). The runner prints the
wall time of every copy beside its verdict.

===============  =================================================================
Verdict          Meaning
===============  =================================================================
killed           A ``RESULT`` FAIL line, an assertion or the cycle watchdog
survived         Every case passed
not built        The copy does not compile, which is no kill
timed out        Wall-clock limit reached (3,600 s a step), which is no kill
line gone        The old text is in no line of the file, so nothing was run
not run          The test fails on the unchanged copy, so it cannot tell a mutant
proof failed     The row's equivalence proof did not pass
===============  =================================================================

The script exits non-zero when a row survives without a waiver, times out, is
not run, does not build, has lost its line or fails its proof, and it names
each row that must leave the table. A survivor gets a new test case or an
equivalence proof. A proof is an eqy configuration ``dv/mutants/<id>.eqy``,
and the row's last column then starts with ``equivalent``. The script runs
the proof on every copy of the row, with ``@gold@`` set to the repository and
``@gate@`` to the mutated copy, and still runs the row's test. A row marked
equivalent without its configuration fails as a failed proof. Every other
reason in the last column counts as a waiver, a row whose proof is still open
included, and at most two rows may carry one. With a third, every row is still
run and reported, and the script then exits non-zero. A unit's rows are run alone with ``-u``, as in
``scripts/mutants_run.py -j 2 -u droop_agent -u actuator``.

A proof resets both designs in the first cycle, either through a wrapper
(``dv/mutants/bank_wrap.sv``) or by simulating
one reset cycle in Yosys and keeping the register values as initial values.
The mutated register and the valid bits that qualify its reads stay
unmatched, so eqy proves them by induction from reset within one partition,
and every other register is matched by name and proved on its own. The
induction depth of such a partition must exceed the cycles from the load of
the register to its read, 14 for the calibration's 12 stages. The bank wrapper
registers the bank's outputs so that the valid chain is not cut at an output
port.

Results
~~~~~~~

The first draw (seed ``hirta-pmc mutants 1``) gave 30 rows, 15 control and
15 datapath. Every row was run on seed 1, and every named test passed on the
unchanged copy.

===================  ====  ======  ========  ===============
Unit                 Rows  Killed  Survived  Survivor rows
===================  ====  ======  ========  ===============
droop_agent          2     2       0
actuator             3     3       0
configuration        4     3       1         m07 (proved)
sequencer            1     1       0
activity_estimator   4     3       1         m12
calibration          2     1       1         m15
limit_controller     2     2       0
thermal_limiter      2     1       1         m20
allocator            4     3       1         m24
ramp_limiter         3     1       2         m25, m26
monitor              3     3       0
===================  ====  ======  ========  ===============

No row failed to build and no line was gone in that run. A later change to
the stage X search moved the lines of m04 and m05, which then left the table,
and a second draw (seed ``hirta-pmc mutants 2``) added m31 and m32 on the
actuator. Both are killed. A draw of a few rows is limited to the units that
lost rows with ``--units``, and the header line of the draw names them.

The survivors of the first run were then handled as follows:

==========  ==========================================================================
Row         Outcome
==========  ==========================================================================
m07         Proved equivalent with eqy, before the row left the table
m20         Killed by the thermal bench case ``thermal_back_to_back``. The row is in
            the abort branch, and the mutant loses a start in the cycle after an
            abort, which is what follows an abort in the boundary cycle.
m12         Proved equivalent (``dv/mutants/m12.eqy``)
m15         Proved equivalent (``dv/mutants/m15.eqy``)
m24         Proved equivalent (``dv/mutants/m24.eqy``)
m25, m26    Waived. Equivalent by reading, but the load and the first read are 32
            and about 50 cycles apart (``slack_term`` is loaded in the cycle after
            the caps step), deeper than an induction over the whole ramp limiter can
            go.
m11         Killed by the estimator's ``IDLE WALK`` assertion (the walk rests at
            step 0 whenever it is not running) in the bench case with an abort.
==========  ==========================================================================

Rows m14 and m19 left the table when the estimator's full-rate stage and the
hotspot levels were rewritten and their lines were gone. A third draw (seed
``hirta-pmc mutants 3``, units ``activity_estimator`` and ``thermal_limiter``)
added m33, a datapath row in the leakage interpolation, and m34, a control row
in the hotspot pass of the thermal limiter. The rows were committed before
they were run, and both are killed on seed 1 (m33 by nine estimator cases,
m34 by seven thermal cases). The table holds 30 rows again.

Mutant m32 left the table when the stage X search was rewritten for the
present P-state and its line was gone. A fourth draw (seed
``hirta-pmc mutants 4``, unit ``actuator``, one row) added m35, a datapath row
in the actuator's output level, which the actuator bench kills.

Mutant m07 left the table when the commit check became sequential and its
line was gone, together with its proof and the check wrapper. A fifth draw
(seed ``hirta-pmc mutants 5``, unit ``configuration``, one row) added m36, a
datapath row in the shadow read words, which the configuration bench kills.
On the sequential check m06, m08 and m09 are killed by the configuration
bench (seed 1).

The state of the 30 rows is: 25 killed (m01 to m03, m06, m08 to m11, m13,
m16 to m18, m20 to m23, m27 to m31, m33 to m36), 3 proved equivalent (m12,
m15, m24) and 2 waived (m25, m26).

m11 sets the walk step to all ones on an abort instead of zero. The walk is
idle until the next start, which clears the step before any valid walk slot,
and the MAC tags that carry the step while their valid bits are clear are read
only under those bits, so the outputs do not change. Two eqy runs did not
decide it: one over the flattened estimator (no result in 15 minutes), and
one with the counters, the leakage and the scale units as black boxes (the
partition step had not finished after 13 minutes). The estimator now asserts
that the walk rests at step 0 whenever it is not running, which holds after a
full walk, a flush and reset, and the mutant breaks it in the first cycle
after an abort.

CI run
------

``.ci/run`` calls ``make ci``, which runs ``scripts/ci.sh`` on every core of
the machine. All five targets start together, and each target's log and time
are printed at the end:

- ``lint`` and ``elab``, one process each.
- ``formal``, two proofs at a time, with one build job for its simulation
  benches.
- ``coverage``, which runs ``make test`` on two cores fewer than the machine
  has and then checks the coverage targets. ``make test`` builds the top
  level first, alone, and then runs the unit benches beside the top-level
  tests.
- ``mutants``, at nice 10, with no copy started before ``make coverage``
  has ended.

The top-level build with coverage is the largest group of processes in the
run. At six jobs it peaked at 11,259 MB of summed resident memory when
Verilator built the model itself (``--binary``), because Verilator stays
resident at 2.3 GB through the compile. ``make top-build`` now verilates
first and compiles after Verilator has exited, which peaked at 8,946 MB
(``make top-build JOBS=6``, 11 min 24 s beside two layouts). A
``.ci/run`` whose unit benches and mutant copies were built beside the
top-level build was stopped by the kernel for lack of memory on a 24 GB
machine, with Verilator killed by signal 9. ``make test`` therefore runs
its top-level build alone before the unit benches and the top-level tests.
The unit benches build six at a time beside the top-level tests, and a
rehearsal of ``.ci/run`` in which four mutant copies also built their ramp
limiter benches then (each bench near 4.4 GB at its peak) left the machine
without free memory for more than half an hour. ``scripts/ci.sh`` therefore
keeps a share of 0 in ``build/ci/mutants.share`` until ``make coverage``
ends, which holds every copy, and the core count after it.

The mutant copies run at nice 10, so they take the cores that the tests and
proofs leave idle, and they yield to the allocator proof. In an earlier run
at the same priority beside the tests that proof went past 1,800 s, against
969 s in the ``.ci/run`` of e324165, where the copies followed the tests.
The runner reads the share file before it starts each copy. Because a copy
at nice 10 can wait behind the proofs, a step of the mutant runner may take
3,600 s before it counts as timed out.

Three changes cut the processor time of the builds without changing what
they check:

- Every Verilator build compiles through ccache, which ``.ci/run`` installs,
  with its cache in ``build/ccache``. Builds with the same options share the
  Verilator runtime objects (about 37 s of processor time for each build)
  and the precompiled headers while the mutant leaves the headers alone. The
  groups of generated C++ that hold the changed logic are compiled again.
- The allocator, ramp and thermal benches are compiled at ``-O0``. The
  others stay at ``-O1``, because the actuator and estimator benches ran 4
  and 10 times longer at ``-O0`` (98 s against 23 s and 153 s against 16 s
  of processor time), which takes back more than the compile saves and
  brings the estimator run near the 600 s limit of a bench on a loaded
  machine.
- eqy proves the partitions of a mutant proof four at a time.

We could not run ``.ci/run`` while other work shared the machine, so the
figures below were measured piece by piece at a load average of 13 to 25 on
8 cores, next to those of the last ``.ci/run`` (e324165, 8 cores, beside one
layout at low priority). The ramp bench was built on the tree with the
per-unit configuration members, and the proofs were run on ed1e50d, whose
allocator and calibration differ from it only in the type of their
configuration port.

===============================  ==========================  ===================================
Piece                            ``.ci/run`` of e324165      Measured alone under load
===============================  ==========================  ===================================
``make coverage``                1,388 s (top-level build    not run alone
                                 1,023 s, of which 539 s
                                 front end, then the tests)
``make mutants``, after the      1,547 s                     not run whole
tests
Ramp bench build                 792 s at ``-O1``            504 s at ``-O0``, 214 s of it in
                                 (725 s compile, 108 MB)     the compile (124 MB), 19 of 19
                                                             cases pass (``make unit-ramp``)
Ramp bench run                   4 s                         23 s
Copy of m25 (ramp bench)         683 s                       221 s, survived and waived as
                                                             before, 129 s of compile with the
                                                             runtime objects and precompiled
                                                             headers from the cache
                                                             (``scripts/mutants_run.py -i m25``)
Copy of m24 (allocator bench)    272 s                       131 s, proof passes four partitions
                                                             at a time, bench at ``-O0``
                                                             (``scripts/mutants_run.py -i m24``)
Thermal bench build              268 s at ``-O1``            152 s at ``-O0``, 10 of 10 cases
                                                             pass (``make unit-thermal``)
Allocator bench build            383 s at ``-O1``            72 s at ``-O0``, 32 of 32 cases
                                                             pass (``make unit-allocator``)
Proof of m15                     about 1,000 s, one          1,182 s wall and 692 s of
                                 partition at a time         processor time at four at a time,
                                                             passes
Allocator proof                  969 s with bitwuzla         yices and boolector both undecided
                                                             after 15 min of processor time, so
                                                             bitwuzla stays
===============================  ==========================  ===================================

From these we estimate the run at about 31 minutes on an idle 8-core
machine. Coverage should end near its earlier 1,388 s, because the copies
yield to it and its own unit builds are shorter. We estimate that the mutant
copies need about 6,500 s of processor time instead of about 11,000 s, that
about 2,500 s of it comes from idle cores before the tests end, and that the
rest takes about 8 minutes on all cores after them.

Not yet covered
---------------

- The ``WATCHDOG`` interrupt and ``EV_WATCHDOG``, which no legal
  configuration can raise, and ``EV_LIMIT_BINDING``, ``EV_HOTSPOT_LIMIT``
  and ``EV_PSTATE_TIMEOUT`` in the log test.
- An event dropped because its source fires again while its pending bit is
  set, at the top level. The arbiter's order is not given, so a top-level
  test counts such drops only in total (``dir_mon_log_drops``), and the
  monitor unit bench places them against a model of the arbiter.
- A log pop and a log write in one cycle.
- Emergency and critical readings inside each stage window.
