Hirta-PMC interface specification
=================================

Hirta-PMC is the droop-response and power-capping controller of a 32-core
compute die. It has two paths. The fast path works every cycle: 32 droop agents
request clock stretch and throttle, rail current trips and the emergency input
raise throttle levels, and the actuator drives the registered outputs. The
interval path runs once per control interval. A sequencer walks estimation,
calibration, limits, allocation, budget-to-level conversion and ramp limiting,
and each stage hands its result to the next through registers. Firmware sets
policy through an APB4 register port and never sits in a control loop.

This document specifies what is seen at the ports and registers, fully enough to
verify from. The division into units is described in the unit note, which a
verifier does not need.

Die and sizing
--------------

The block is sized for one die and is not parameterized beyond it.

=====================  =====  ==================================================
Item                   Count  Arrangement
=====================  =====  ==================================================
Cores                  32     Core c is in cluster c/4 and on rail c/8
Clusters               8      Cluster k holds cores 4k to 4k+3 and is hotspot k
Rails                  4      Rail r feeds clusters 2r and 2r+1 (cores 8r to 8r+7)
Partitions             8      Each core maps to one partition (``CORE_PART``)
Activity events        16     Per core, 0 to 3 counts per cycle each
Thermal sensors        40     Each maps to one hotspot (``SENSOR_HOTSPOT``)
=====================  =====  ==================================================

Clock and reset
---------------

There is one clock, ``clk_i``, the uncore clock, with a target of 450 MHz. Every
port is synchronous to it except ``emergency_i`` and ``rst_ni``.

``rst_ni`` is active low. It asserts asynchronously and is released
synchronously through a two-stage reset synchronizer, so the logic leaves reset
on the second rising edge after ``rst_ni`` rises. There is only one clock
domain, so a reset always resets the whole block. Reset is fail-safe:

- While reset is asserted, and until the internal reset is released, every
  ``throttle`` output is 15, every ``stretch`` output is 1, no
  ``pstate_valid`` is asserted, ``irq_o`` is 0 and ``pready`` is 0. No port
  accepts a transfer while the logic behind it is in reset.
- Sensor codes, events, regulator samples and thermal readings are ignored until
  the internal reset is released.
- Reset returns every register to its reset value, clears the counters and the
  event log, and clears the lock bits. The reset configuration passes the commit
  check, so the block controls the die without firmware.
- After release, each stretch drops once the code is above threshold 2 plus its
  hysteresis and the reset-default hold of 255 cycles has run. Slow levels start
  at 15, so the cores come up through the ramp limiter at the programmed step.
- The first APB access may start in the first cycle after the internal reset is
  released.

Ports
-----

Per-core and per-rail ports are packed arrays of structs whose types are
parameters of ``hrt_pmc`` with defaults from ``hrt_pkg``.

=================  =========  ==================  ======================================================
Port               Direction  Type                Content
=================  =========  ==================  ======================================================
``clk_i``          in         logic               Uncore clock
``rst_ni``         in         logic               Asynchronous active-low reset
``apb_req_i``      in         ``hrt_apb_req_t``   APB4 request: psel, penable, pwrite, paddr[15:0],
                                                  pwdata[31:0], pstrb[3:0], pprot[2:0]
``apb_rsp_o``      out        ``hrt_apb_rsp_t``   APB4 response: pready, prdata[31:0], pslverr
``core_req_i``     in         ``hrt_core_req_t``  Per core: code[7:0], events[15:0][1:0], pstate_ack
                              x 32
``core_rsp_o``     out        ``hrt_core_rsp_t``  Per core: throttle[3:0], stretch, pstate_valid,
                              x 32                pstate_target[2:0], all registered
``vr_i``           in         ``hrt_vr_sample_t`` Per rail: valid, current[15:0], voltage[11:0]
                              x 4
``therm_i``        in         ``hrt_therm_sample_t``  valid, id[5:0], reading[11:0]
``emergency_i``    in         logic               Asynchronous, active high
``irq_o``          out        logic               Level, OR of the enabled interrupt status bits
=================  =========  ==================  ======================================================

Sensor code
  An 8-bit delay-monitor code per core, sampled every cycle. A lower code
  means less timing slack.

Activity events
  Sixteen 2-bit counts per core per cycle. One event, selected by
  ``ISSUE_EVENT`` (default 0), counts issued instructions. At most 3 issue in a
  cycle, which is the peak rate.

Throttle
  Level L limits the core's issue rate to (16 - L)/16 of its peak, so the cap is
  16 - L sixteenths and never below 1.

Stretch
  A clock-stretch request, driven by the droop agent alone.

P-state
  ``pstate_valid`` and ``pstate_target`` form a request that is held, with the
  target stable, until ``pstate_ack`` is seen high. P-state p runs the core at
  (8 - p)/8 of its peak clock. The acknowledged P-state becomes the core's
  present P-state.

Regulator telemetry
  Each rail delivers one sample every 64 cycles with ``valid`` high for one
  cycle. Rails are not phase aligned. Current has 6 fraction bits (1/64 A) and
  voltage 11 fraction bits (1/2048 V).

Thermal bus
  One reading per cycle at most, with the sensor id (0 to 39) and a 12-bit code
  of 1/16 degree C. A reading with an id of 40 or more is ignored.

Emergency
  Passes a two-flop synchronizer. While the synchronized level is high every
  core's throttle is at least ``EMERGENCY_LEVEL``.

Number formats
--------------

=====================  ===========  ======================================================
Quantity               Format       Notes
=====================  ===========  ======================================================
Power                  UQ12.8       20 bits, 1/256 W per LSB, every budget, limit, share,
                                    estimate and measured power
Dynamic power          UQ12.12      24 bits, used inside the estimator and for the full-rate
                                    dynamic figure
Rail power             UQ12.8       current x voltage, shifted right by 9
Temperature            UQ8.4        12-bit code, 1/16 degree C, code 0 is 0 degrees C
PI gains               UQ4.12       16 bits
Calibration gain       UQ2.14       16 bits, 0x4000 is 1.0
Calibration offset     Q12.8        21 bits, two's complement, read sign-extended
Energy counters        64 bits      power LSB times cycles
Issue-rate scale       UQ0.20       16 / (3 x interval)
Feature scale          UQ0.24       per event
Feature weight         Q3.12        16 bits, two's complement, W per unit feature
Estimate bias          Q11.12       24 bits, two's complement
=====================  ===========  ======================================================

The full scale of a core's estimate is 16 W.

APB4 port
---------

The port is a 32-bit APB4 slave with a 16-bit byte address. Registers are 32
bits wide and word aligned. ``paddr[1:0]`` is ignored. ``pprot`` is accepted and
ignored.

- A write to a configuration or control register completes with no wait state
  (``pready`` high in the access phase).
- A read of a configuration, control or status register completes with one wait
  state (``pready`` high in the second cycle of the access phase).
- Accesses to the monitor's range (0x1000 to 0x1FFF) complete when the monitor
  answers. The bound is given in the monitor section.
- ``pstrb`` selects the bytes written. Bits of a register beyond its field width
  are ignored on write and read as zero.
- ``pslverr`` is returned, with no effect on any register, for an access to an
  unmapped address, a write to a read-only register, a write to a shadow
  register while a commit is pending, a write to a locked register, and a write
  to ``COMMIT`` while a commit is pending. A read of a write-only register
  returns zero with ``pslverr`` low.

Address map
-----------

===============  ===========================================
Range            Content
===============  ===========================================
0x0000 - 0x00FF  Identification and control
0x0100 - 0x07FF  Shadow configuration registers
0x0800 - 0x0BFF  Read-only status
0x1000 - 0x1FFF  Monitor: interrupts, event log, counters
===============  ===========================================

Control registers
~~~~~~~~~~~~~~~~~

======  ==============  ======  =========  ==========================================================
Offset  Name            Access  Reset      Meaning
======  ==============  ======  =========  ==========================================================
0x0000  ID              RO      0x48525450 Block identifier
0x0004  VERSION         RO      0x00010000 Major version in bits 31:16, minor in 15:0
0x0008  COMMIT          WO      -          Writing 1 to bit 0 requests a commit of the shadow set
0x000C  COMMIT_STATUS   RO      0          [0] pending, [1] accepted and waiting for the boundary,
                                           [7:4] reason code of the last rejection,
                                           [8] last commit rejected, [9] last commit applied
0x0010  LOCK            W1S     0          [0] PL1_LIMIT, [1] PL2_LIMIT, [2] RESERVE,
                                           [3] RAIL_CURRENT_LIMIT, [4] THERMAL_LIMIT and CRITICAL_LIMIT
======  ==============  ======  =========  ==========================================================

Shadow configuration registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every field of the configuration has one register, and an array has one
register per element at consecutive offsets (element i at offset + 4i). Writes
go to the shadow copy, and a read returns the shadow copy. The active copy,
which the logic uses, changes only when a commit is applied. ``SENSOR_ENABLE``
holds sensors 0 to 31 in its first register and 32 to 39 in bits 7:0 of its
second. ``LEAK_TABLE`` entry 8t + v holds the leakage at temperature
breakpoint t and voltage breakpoint v. ``WD_LIMIT`` elements are in stage order
E, C, L, A, X, R.

======  =====================  =====  ====  =======================  ================================================================
Offset  Name                   Count  Bits  Reset                    Meaning
======  =====================  =====  ====  =======================  ================================================================
0x0100  INTERVAL               1      16    512                      Control interval in cycles, 512 to 65,535
0x0104  WD_LIMIT               6      9     96, 20, 16, 200, 40, 80  Watchdog limit per stage E, C, L, A, X, R in cycles
0x011C  DROOP_TH1              1      8     96                       Threshold 1, throttle
0x0120  DROOP_TH2              1      8     64                       Threshold 2, stretch; must be below threshold 1
0x0124  DROOP_HYST1            1      8     8                        Release hysteresis of threshold 1
0x0128  DROOP_HYST2            1      8     8                        Release hysteresis of threshold 2
0x012C  DROOP_HOLD             1      8     255                      Minimum hold in cycles, 8 to 255
0x0130  DROOP_LEVEL            1      4     8                        Droop throttle level
0x0134  CODE_VALID_MIN         1      8     16                       Lowest valid sensor code
0x0138  CODE_VALID_MAX         1      8     250                      Highest valid sensor code
0x013C  FAULT_TIME             1      16    1024                     Cycles out of range before a sensor faults; must exceed the hold
0x0140  STUCK_TIME             1      16    4096                     Cycles unchanged while a sibling changes before a sensor faults
0x0144  FAULT_CLEAR_TIME       1      16    1024                     Cycles in range and changing before a fault clears
0x0148  FAULT_LEVEL            1      4     12                       Safe throttle level of a faulted agent
0x014C  EST_OFFSET             16     18    0                        Feature offset per event, in counts
0x018C  EST_SCALE              16     24    0                        Feature scale per event, UQ0.24
0x01CC  EST_WEIGHT             16     16    0                        Feature weight per event, signed Q3.12 W
0x020C  EST_BIAS               1      24    0                        Estimate bias, signed, 12 fraction bits, W
0x0210  RATE_SCALE             1      16    10923                    16 / (3 x interval), 20 fraction bits
0x0214  ISSUE_EVENT            1      4     0                        Event index that counts issued instructions
0x0218  CAP_TOL_SHIFT          1      3     3                        Cap-limited tolerance, 2^-n of available
0x021C  BLAME_WEIGHT           16     4     1 for event 0, else 0    Per-event weight of the blame activity
0x025C  LEAK_TABLE             64     20    0                        Per-core leakage, entry 8t + v, power format
0x035C  LEAK_V_BASE            1      12    0                        Voltage of breakpoint 0, voltage code
0x0360  LEAK_V_SHIFT           1      4     8                        Voltage breakpoint spacing 2^n codes
0x0364  LEAK_T_BASE            1      12    0                        Temperature of breakpoint 0, temperature code
0x0368  LEAK_T_SHIFT           1      4     8                        Temperature breakpoint spacing 2^n codes
0x036C  CAL_GAIN_MIN           1      16    0x2000                   Lowest calibration gain, UQ2.14
0x0370  CAL_GAIN_MAX           1      16    0x8000                   Highest calibration gain, UQ2.14
0x0374  CAL_GAIN_STEP          1      16    0x0040                   Largest gain step per interval
0x0378  CAL_OFFSET_MAX         1      20    0x01000                  Offset range is plus or minus this, power format
0x037C  CAL_OFFSET_STEP        1      20    0x00010                  Largest offset step per interval
0x0380  PL1_LIMIT              1      20    0xFFFFF                  PL1 package limit, power format (lock bit 0)
0x0384  PL2_LIMIT              1      20    0xFFFFF                  PL2 package limit, power format (lock bit 1)
0x0388  RESERVE                1      20    0                        Budget reserve, power format (lock bit 2)
0x038C  PL1_SHIFT              1      4     8                        PL1 EMA alpha 2^-k per sample
0x0390  PL2_SHIFT              1      4     2                        PL2 short-window alpha 2^-k per sample
0x0394  PL1_KP                 1      16    0x0400                   PL1 proportional gain, UQ4.12
0x0398  PL1_KI                 1      16    0x0200                   PL1 integral gain, UQ4.12
0x039C  PL2_KP                 1      16    0x0400                   PL2 proportional gain
0x03A0  PL2_KI                 1      16    0x0200                   PL2 integral gain
0x03A4  RAIL_CURRENT_LIMIT     4      16    0xFFFF                   Peak current limit per rail, current code (lock bit 3)
0x03B4  RAIL_KP                1      16    0x0400                   Rail loop proportional gain
0x03B8  RAIL_KI                1      16    0x0200                   Rail loop integral gain
0x03BC  RAIL_BUDGET_MAX        1      20    0xFFFFF                  Rail budget ceiling, power format
0x03C0  TRIP_LEVEL             1      4     10                       First trip level
0x03C4  TRIP_STEP              1      4     2                        Trip level increase per further over-limit sample
0x03C8  DROPOUT_TIMEOUT        1      8     192                      Cycles without a sample before a rail drops out
0x03CC  SENSOR_HOTSPOT         40     3     sensor / 5               Hotspot of each thermal sensor
0x046C  SENSOR_ENABLE          2      32    all ones                 Sensor enables, sensors 0 to 31 then 32 to 39
0x0474  TEMP_VALID_MIN         1      12    0x010                    Lowest valid reading
0x0478  TEMP_VALID_MAX         1      12    0xFF0                    Highest valid reading
0x047C  TEMP_STALE_TIME        1      16    4096                     Cycles without a reading before a sensor is stale
0x0480  THERMAL_LIMIT          1      12    0x5F0                    Hotspot limit (lock bit 4)
0x0484  THERMAL_MARGIN         1      12    0x050                    Margin above the limit for whole-hotspot throttling
0x0488  CRITICAL_LIMIT         1      12    0x6E0                    Critical reading (lock bit 4)
0x048C  THERMAL_KP             1      16    0x0400                   Hotspot loop proportional gain
0x0490  THERMAL_KI             1      16    0x0100                   Hotspot loop integral gain
0x0494  HOTSPOT_SAFE_LEVEL     1      4     8                        Level of a hotspot with no valid sensor
0x0498  EMERGENCY_LEVEL        1      4     15                       Emergency and critical level
0x049C  CORE_PART              32     3     0                        Partition of each core
0x051C  PART_ENABLE            1      8     0x01                     Partition enables
0x0520  PART_WEIGHT            8      8     16                       Partition weight
0x0540  PART_MIN               8      20    0                        Guaranteed minimum, power format
0x0560  PART_CAP               8      20    0xFFFFF                  Cap, power format
0x0580  PART_ALLOWANCE         8      8     128                      Ramp allowance, sixteenths per interval
0x05A0  RAMP_STEP              1      10    128                      Largest rise of the total issue rate per interval, sixteenths
0x05A4  RAMP_HEADROOM          1      4     1                        Reclaim headroom above usage, sixteenths
0x05A8  CORE_RATE_LIMIT        1      4     4                        Largest grant to one core per interval, levels
0x05AC  STAGGER                1      8     1                        Cycles between grant applications
0x05B0  BLAME_COUNT            1      4     4                        Droops within the blame window that cut the allowance
0x05B4  BLAME_INTERVALS        1      4     8                        Blame window in intervals
0x05B8  PENALTY_SHIFT          1      2     1                        Cut allowance is allowance >> n
0x05BC  PENALTY_INTERVALS      1      8     16                       Intervals the cut lasts
0x05C0  PSTATE_TARGET          32     3     0                        Firmware P-state target per core
0x0640  PSTATE_LEVEL           1      4     12                       Throttle level at or above which the P-state is lowered
0x0644  PSTATE_DOWN_INTERVALS  1      4     4                        Intervals at or above PSTATE_LEVEL before a step down
0x0648  PSTATE_UP_INTERVALS    1      4     4                        Intervals at level 0 before a step back toward the target
0x064C  PSTATE_TIMEOUT         1      16    1024                     Cycles without acknowledge before the timeout flag
======  =====================  =====  ====  =======================  ================================================================

Status registers
~~~~~~~~~~~~~~~~

Status registers are read-only and show the live value in the cycle of the
access. Figures written by a stage are valid from that stage's end until its
next run.

======  ===============  =====  ===============================================================
Offset  Name             Count  Content
======  ===============  =====  ===============================================================
0x0800  CORE_LEVEL       32     [3:0] output level, [7:4] slow level, [11:8] target level,
                                [14:12] present P-state, [16] sensor faulted
0x0880  CORE_ESTIMATE    32     Raw estimate of the last window, power format
0x0900  CORE_DEMAND      32     Calibrated and capped full-rate demand, power format
0x0980  CORE_BUDGET      32     Core budget of the last allocation, power format
0x0A00  CORE_ISSUED      32     Issued instructions of the last window
0x0A80  PART_SHARE       8      Partition share of the last allocation, power format
0x0AA0  PACKAGE_BUDGET   1      Package budget less the reserve
0x0AA4  PL1_BUDGET       1      PL1 loop output
0x0AA8  PL2_BUDGET       1      PL2 loop output
0x0AAC  PL1_POWER        1      Long-window average of package power
0x0AB0  PL2_POWER        1      Short-window average of package power
0x0AC0  RAIL_POWER       4      Latest rail power
0x0AD0  RAIL_BUDGET      4      Rail loop output
0x0AE0  CAL_GAIN         4      Calibration gain per rail
0x0AF0  CAL_OFFSET       4      Calibration offset per rail, sign-extended
0x0B00  HOTSPOT_TEMP     8      Hotspot temperature latched at the last boundary
0x0B20  FLAGS            1      [3:0] rail dropped out, [11:4] hotspot without valid sensor,
                                [19:12] partition penalized, [20] increase withheld,
                                [21] minimums scaled
0x0B24  INTERVAL_COUNT   1      Boundaries since reset
0x0B40  STAGE_CYCLES     6      Cycles taken by each stage in the last sequence, E to R
======  ===============  =====  ===============================================================

Commit
------

Firmware writes the shadow registers and then writes 1 to ``COMMIT``. From
that write until the commit is applied or rejected the commit is pending. While
it is pending the shadow registers are frozen, and a write to any of them is
refused with ``pslverr``. The check runs over the cycles after the ``COMMIT``
write and registers its result. A rejected commit clears the pending state,
leaves the active set untouched, records its reason code in ``COMMIT_STATUS``,
raises the ``COMMIT_REJECT`` interrupt and logs the event. An accepted commit
waits for the next interval boundary, where every shadow register is copied to
its active register in one cycle, the ``COMMIT_APPLIED`` interrupt is raised
and pending clears. When the check has not finished by a boundary, the commit
waits for the following one.

The check rejects a commit when any condition below holds. It reports the
first that holds in the order RESERVE, MIN_SUM, then codes 3 to 10 in turn.

====  ================  ============================================================
Code  Name              Condition
====  ================  ============================================================
1     MIN_SUM           Sum of ``PART_MIN`` over enabled partitions exceeds
                        ``PL1_LIMIT - RESERVE`` or ``PL2_LIMIT - RESERVE``
2     RESERVE           ``RESERVE`` at or above ``PL1_LIMIT`` or ``PL2_LIMIT``
3     INTERVAL          ``INTERVAL`` below 512
4     THRESHOLD         ``DROOP_TH2`` not below ``DROOP_TH1``
5     HOLD              ``DROOP_HOLD`` below 8
6     MIN_CAP           ``PART_MIN`` above ``PART_CAP`` for an enabled partition
7     FAULT_TIME        ``FAULT_TIME`` not above ``DROOP_HOLD``
8     STEP              ``RAMP_STEP`` below 32 x (``RAMP_HEADROOM`` + 1)
9     WATCHDOG          A ``WD_LIMIT`` element below its stage's worst case
10    RANGE             ``CODE_VALID_MIN`` above ``CODE_VALID_MAX``,
                        ``TEMP_VALID_MIN`` above ``TEMP_VALID_MAX``,
                        ``CAL_GAIN_MIN`` above ``CAL_GAIN_MAX``, or
                        ``ISSUE_EVENT`` above 15
====  ================  ============================================================

Lock bits
  ``LOCK`` bits are set by writing 1 and cleared only by reset. A write to a
  register whose lock bit is set is refused with ``pslverr`` and has no effect.
  The lock protects the shadow copy, so a locked limit can never be committed
  with a new value.

Window set
  At each boundary, before a pending commit is applied, the sequencer copies the
  window set from the active registers: ``INTERVAL``, ``EST_OFFSET``,
  ``EST_SCALE``, ``EST_WEIGHT``, ``EST_BIAS``, ``RATE_SCALE`` and ``CORE_PART``.
  Estimation, calibration, energy charging and blame for the window that just
  ended use the window set, while allocation and every later stage use the new
  active set. ``RATE_SCALE`` must be written together with ``INTERVAL``
  (16 / (3 x interval) with 20 fraction bits) and is not checked.

Stage worst cases
-----------------

======  ===================  ==========================================
Stage   Worst case (cycles)  Limit check
======  ===================  ==========================================
E       90                   ``WD_LIMIT[0]`` at or above 90
C       16                   ``WD_LIMIT[1]`` at or above 16
L       12                   ``WD_LIMIT[2]`` at or above 12
A       200                  ``WD_LIMIT[3]`` at or above 200
X       36                   ``WD_LIMIT[4]`` at or above 36
R       72                   ``WD_LIMIT[5]`` at or above 72
======  ===================  ==========================================

The sequence starts one cycle after the boundary, and each stage starts one
cycle after the previous stage's end. The sum of the worst cases plus the
handoffs fits the 512-cycle minimum interval.

Watchdog
  A stage that runs past its ``WD_LIMIT`` is aborted, as is a sequence that has
  not ended when the next boundary arrives. The rest of the sequence is then
  skipped, no grants are applied in the next window, cap decreases already made
  stand, the ``WATCHDOG`` interrupt is raised and the event is logged with the
  stage.

Where requests meet
-------------------

=============================================  ===============================================================
Requests                                       Outcome
=============================================  ===============================================================
Shadow write while a commit is pending         Refused with ``pslverr``, shadow unchanged
``COMMIT`` write while a commit is pending     Refused with ``pslverr``, the pending commit goes on
Commit applied at a boundary and a stretch     The compare uses the old thresholds up to the boundary cycle and
compare in the same cycle                      the new ones after it, with no pause and no missed cycle
Interrupt status clear (W1C) and a set of the  The set wins
same bit in one cycle
Counter read and interval update of the same   The read waits for the update slot to finish and returns the
counter                                        updated value, or is served first and returns the old value;
                                               the low and high halves always belong to one value
Log pop and a new entry in the same cycle      Both take effect; a full log accepts the entry only after a pop
A fast raise and a grant on one core in the    The raise wins; the grant still lowers the slow level by at most
same cycle                                     its increment, and never below the raised source
Emergency, trip or droop raise during a stage  The raise applies at once; grants computed earlier are applied
                                               as increments and cannot undo it
Two droops on one rail in one cycle            Both are charged, one per cycle, in core order
=============================================  ===============================================================

Errors and their outcomes
-------------------------

================================================  ======================================================================
Condition                                         Outcome
================================================  ======================================================================
Sensor code out of range or stuck                 Safe throttle level, running hold finished, no new stretch, no
                                                  propagation, sticky status, log entry, interrupt
Regulator sample missing past ``DROPOUT_TIMEOUT`` Rail marked dropped out, its calibration frozen, its budget held, its
                                                  calibrated estimate replaces its measurement, log entry, interrupt;
                                                  two good samples restore it
Thermal reading out of range or stale             Sensor excluded; a hotspot with no valid sensor goes to
                                                  ``HOTSPOT_SAFE_LEVEL``
Reading above ``CRITICAL_LIMIT``, emergency input  Emergency level on every core, released only through grants
Budget below the sum of minimums                  Minimums scaled to the budget, interrupt
Stage over its watchdog limit, or a boundary      Rest of the sequence aborted, no grants, interrupt
before the sequence ends
P-state acknowledge missing past the timeout      Request kept valid, interrupt, log entry
Commit rejected                                   Active set unchanged, reason code, interrupt
================================================  ======================================================================

Targets
-------

====================================================================  ==============================================
Target                                                                Where it is measured
====================================================================  ==============================================
Stretch within 2 cycles of a code below threshold 2 at the port,      Droop agent unit test, top-level directed test,
siblings within 3, also in the commit cycle                           assertion in the droop agent
Package power within 2% of the binding limit within 20 intervals of   Closed-loop top-level tests against the plant
a load or limit step, short-window overshoot at most 5%, no rail
over its current limit for more than 2 consecutive samples
Allocation within 1% of the weighted max-min share after 10           Allocator unit test and closed-loop top-level
intervals of constant demand; a power-virus partition never pushes    tests with the reference model
another below its minimum, on a shared rail and hotspot too
Each core's estimate within 0.25% of full scale of a floating-point   Estimator unit test and top-level scoreboard
evaluation of the same model
Allocations never exceed the budget less its reserve; no stretch      Assertions in the allocator, droop agent and
released before its hold; the issue rate of a window at most the      ramp limiter, top-level scoreboard on issued
previous window's plus the step                                       counts
====================================================================  ==============================================
