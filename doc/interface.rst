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
on the second rising edge after ``rst_ni`` rises. Cycle 0 is the cycle that
this second edge starts, and the third rising edge after ``rst_ni`` rises is
the first that samples inputs. There is only one clock domain, so a reset
always resets the whole block. Reset is fail-safe:

- While reset is asserted, and until the internal reset is released, every
  ``throttle`` output is 15, every ``stretch`` output is 1, no
  ``pstate_valid`` is asserted, ``irq_o`` is 0 and ``pready`` is 0. No port
  accepts a transfer while the logic behind it is in reset. These values
  appear as soon as ``rst_ni`` falls, without waiting for a clock edge, and
  ``pready`` is 0 from then on even in the access phase of a transfer.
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
- A reset of the block must also return the P-state of every core to 0. The
  cores' P-state logic is reset by ``rst_ni``.

Ports
-----

Per-core and per-rail ports are packed arrays of structs whose types are
parameters of ``hrt_pmc`` with defaults from ``hrt_pkg``. Two more type
parameters reach no port: ``cfg_t`` (default ``hrt_cfg_t``), the configuration
struct, and ``win_t`` (default ``hrt_win_t``), the window set. ``hrt_pmc``
hands each unit the members of ``cfg_t`` that it reads, with each member type
taken from ``cfg_t`` (``type(cfg.droop)``), so an override of ``cfg_t``
reaches every unit (see Configuration struct below). The window set reaches the
units field by field on ports typed from ``hrt_pkg``, so an override of
``win_t`` must keep the names and widths of those fields.

=================  =========  ======================  ======================================================
Port               Direction  Type                    Content
=================  =========  ======================  ======================================================
``clk_i``          in         logic                   Uncore clock
``rst_ni``         in         logic                   Asynchronous active-low reset
``apb_req_i``      in         ``hrt_apb_req_t``       APB4 request: psel, penable, pwrite, paddr[15:0],
                                                      pwdata[31:0], pstrb[3:0], pprot[2:0]
``apb_rsp_o``      out        ``hrt_apb_rsp_t``       APB4 response: pready, prdata[31:0], pslverr
``core_req_i``     in         ``hrt_core_req_t``      Per core: code[7:0], events[15:0][1:0], pstate_ack
                              x 32
``core_rsp_o``     out        ``hrt_core_rsp_t``      Per core: throttle[3:0], stretch, pstate_valid,
                              x 32                    pstate_target[2:0], all registered
``vr_i``           in         ``hrt_vr_sample_t``     Per rail: valid, current[15:0], voltage[11:0]
                              x 4
``therm_i``        in         ``hrt_therm_sample_t``  valid, id[5:0], reading[11:0]
``emergency_i``    in         logic                   Asynchronous, active high
``irq_o``          out        logic                   Level, OR of the enabled interrupt status bits
=================  =========  ======================  ======================================================

Sensor code
  An 8-bit delay-monitor code per core, sampled every cycle. A lower code
  means less timing slack.

Activity events
  Sixteen 2-bit counts per core per cycle. One event, selected by
  ``ISSUE_EVENT`` (default 0), counts issued instructions. At most 3 issue in a
  cycle, which is the peak rate. The events are counted as presented, with no
  register at the port. The window that a boundary T closes holds the events
  of the cycles from the previous boundary (cycle 0 for the first window) to
  T - 1, and the events of cycle T count in the next window.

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
Demand rate            UQ8.8        16 bits, 1/128 of a core's peak issue rate, 128.0
                                    (``0x8000``) is the full rate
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

======  ==============  ======  ==========  ==========================================================
Offset  Name            Access  Reset       Meaning
======  ==============  ======  ==========  ==========================================================
0x0000  ID              RO      0x48525450  Block identifier
0x0004  VERSION         RO      0x00010000  Major version in bits 31:16, minor in 15:0
0x0008  COMMIT          WO      -           Writing 1 to bit 0 requests a commit of the shadow set
0x000C  COMMIT_STATUS   RO      0           [0] pending, [1] check passed and waiting for a boundary,
                                            [7:4] reason code of the last rejection,
                                            [8] last commit rejected, [9] last commit applied.
                                            [0] set with [1] clear means the check is running
0x0010  LOCK            W1S     0           [0] PL1_LIMIT, [1] PL2_LIMIT, [2] RESERVE,
                                            [3] RAIL_CURRENT_LIMIT, [4] THERMAL_LIMIT and CRITICAL_LIMIT
======  ==============  ======  ==========  ==========================================================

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
0x0218  CAP_TOL_SHIFT          1      3     3                        Fill band tolerance t = 2^-n of the available slots, 0 to 7
0x021C  BLAME_WEIGHT           16     4     nominal die, rail trip   Per-event weight of the blame activity and the rail live load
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
0x0390  PL2_SHIFT              1      4     5                        PL2 short-window alpha 2^-k per sample
0x0394  PL1_KP                 1      16    0                        PL1 proportional gain, UQ4.12
0x0398  PL1_KI                 1      16    0x0400                   PL1 integral gain, UQ4.12
0x039C  PL2_KP                 1      16    0                        PL2 proportional gain
0x03A0  PL2_KI                 1      16    0x0400                   PL2 integral gain
0x03A4  RAIL_CURRENT_LIMIT     4      16    8000                     Peak current limit per rail, current code (lock bit 3)
0x03B4  RAIL_KP                1      16    0x0100                   Rail loop proportional gain
0x03B8  RAIL_KI                1      16    0x0080                   Rail loop integral gain
0x03BC  RAIL_BUDGET_MAX        1      20    27203                    Rail budget ceiling, power format
0x03C0  TRIP_LEVEL             1      4     10                       First escalation level
0x03C4  TRIP_STEP              1      4     2                        Trip level increase per further escalation
0x03C8  DROPOUT_TIMEOUT        1      8     192                      Cycles without a sample before a rail drops out
0x03CC  SENSOR_HOTSPOT         40     3     sensor / 5               Hotspot of each thermal sensor
0x046C  SENSOR_ENABLE          2      32    all ones                 Sensor enables, sensors 0 to 31 then 32 to 39
0x0474  TEMP_VALID_MIN         1      12    0x010                    Lowest valid reading
0x0478  TEMP_VALID_MAX         1      12    0xFF0                    Highest valid reading
0x047C  TEMP_STALE_TIME        1      16    4096                     Cycles without a reading before a sensor is stale
0x0480  THERMAL_LIMIT          1      12    0x5F0                    Hotspot limit (lock bit 4)
0x0484  THERMAL_MARGIN         1      12    0x050                    Margin above the limit for the hotspot-over event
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
0x0640  PSTATE_LEVEL           1      4     12                       Target level at or above which the P-state is lowered
0x0644  PSTATE_DOWN_INTERVALS  1      4     4                        High windows before a step down
0x0648  PSTATE_UP_INTERVALS    1      4     4                        Relief windows before a step back toward the target
0x064C  PSTATE_TIMEOUT         1      16    1024                     Cycles without acknowledge before the timeout flag
0x0650  RAIL_MARGIN            1      16    800                      Rail loop setpoint below each rail limit, current code
0x0654  RAIL_NOMINAL_VOLTAGE   1      12    0x6CD                    Nominal rail voltage for the commit check, voltage code
0x0658  RAIL_MODEL_A           1      16    662                      Model step coefficient A, UQ0.16
0x065C  RAIL_MODEL_B           1      16    3953                     Model step coefficient B, UQ0.16
0x0660  RAIL_AHEAD_A           1      16    10597                    Look-ahead step coefficient A, UQ0.16
0x0664  RAIL_AHEAD_B           1      16    15812                    Look-ahead step coefficient B, UQ0.16
0x0668  RAIL_AHEAD_SHIFT       1      2     2                        Look-ahead step is 2^n model steps
0x066C  RAIL_LOAD_GAIN         1      16    1928                     Rail current per unit of activity per cycle, UQ8.8 current code
0x0670  RAIL_LOAD_OFFSET       1      16    361                      Rail current at zero activity, current code
0x0674  RAIL_CORRECT_SHIFT     1      3     0                        A sample corrects the model current by 2^-n of its error
0x0678  RAIL_BIAS_SHIFT        1      3     2                        A sample moves the model bias by 2^-n of its error, must be at or above RAIL_CORRECT_SHIFT
0x067C  RAIL_RISE              1      20    6800                     Rail budget ceiling above the rail power, power format
0x0680  CAL_SETTLE             1      4     5                        Windows skipped from a load change, 0 for none
0x0684  FILL_RUNS              1      4     4                        Filled windows in a row below the remembered rate before it steps, 1 to 15 (0 acts as 1)
======  =====================  =====  ====  =======================  ================================================================

Status registers
~~~~~~~~~~~~~~~~

Status registers are read-only and show the live value in the setup cycle of
the access. Figures written by a stage are valid from that stage's end until its
next run. ``INTERVAL_COUNT`` takes its new value in the cycle after a boundary,
so a read whose setup cycle is S returns the number of boundaries before S,
and a read set up in a boundary cycle still returns the old count.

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
0x0AA0  PACKAGE_BUDGET   1      Package budget less the reserve, 0xFFFFF until the first stage L
0x0AA4  PL1_BUDGET       1      PL1 loop output, 0xFFFFF until the first stage L
0x0AA8  PL2_BUDGET       1      PL2 loop output, 0xFFFFF until the first stage L
0x0AAC  PL1_POWER        1      Long-window average of package power
0x0AB0  PL2_POWER        1      Short-window average of package power
0x0AC0  RAIL_POWER       4      Latest rail power
0x0AD0  RAIL_BUDGET      4      Rail loop output
0x0AE0  CAL_GAIN         4      Calibration gain per rail
0x0AF0  CAL_OFFSET       4      Calibration offset per rail, sign-extended
0x0B00  HOTSPOT_TEMP     8      Hotspot temperature latched at the last boundary
0x0B20  FLAGS            1      [3:0] live ``dropout`` of each rail, [11:4] hotspot without valid sensor,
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
refused with ``pslverr``. The check is sequential and takes a fixed 54 cycles
from the ``COMMIT`` write to its result, whatever the configuration. A rejected
commit clears the pending state, leaves the active set untouched, records its
reason code in ``COMMIT_STATUS``, raises the ``COMMIT_REJECT`` interrupt and
logs the event. An accepted commit waits for the next interval boundary, where
every shadow register is copied to its active register in one cycle, the
``COMMIT_APPLIED`` interrupt is raised and pending clears. Only a commit whose
check has passed before a boundary is applied at that boundary. A commit still
being checked when a boundary comes waits for the following one.

The check rejects a commit when any condition below holds. It reports the
first that holds in the order RESERVE, MIN_SUM, then codes 3 to 11 in turn.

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
8     STEP              ``RAMP_STEP`` below 32 x (``RAMP_HEADROOM`` + 1 + B), with
                        B = 2^(3 - ``CAP_TOL_SHIFT``) for a shift below 2, 3 for
                        a shift of 2, 2 for a shift of 3 or 4 and 1 otherwise
9     WATCHDOG          A ``WD_LIMIT`` element below its stage's worst case
10    RANGE             ``CODE_VALID_MIN`` above ``CODE_VALID_MAX``,
                        ``TEMP_VALID_MIN`` above ``TEMP_VALID_MAX``,
                        ``CAL_GAIN_MIN`` above ``CAL_GAIN_MAX``, or
                        ``ISSUE_EVENT`` above 15
11    RAIL_MIN          For some rail, the guaranteed portions of the enabled
                        partitions on that rail exceed the rail's power at its
                        limit less the margin (see below)
====  ================  ============================================================

Code 8 reads ``CAP_TOL_SHIFT`` as well as the two ramp registers, and every
commit is checked as a whole, so a commit that changes only the tolerance can
be rejected. With ``RAMP_STEP`` at 128 and ``RAMP_HEADROOM`` at 1, for
example, a shift of 3 passes and a shift of 1 is rejected, because its floor is
32 x (1 + 1 + 4) = 192. The reset set is the first of these, and its floor of
32 x (1 + 1 + 2) is exactly its step of 128. The floor runs from 64 (headroom 0,
shift 5 or above) to 768 (headroom 15, shift 0), so it always fits the 10 bits
of ``RAMP_STEP``. B is the reclaim charge of one core above the headroom, and
its derivation is given under Boundary clamp in the ramp limiter.
``FILL_RUNS`` is not checked, because every value from 0 to 15 is legal.

Rail feasibility
  Each enabled partition's ``PART_MIN`` is split equally over its n(p) cores,
  and each core's part is truncated to the power LSB,
  ``floor(PART_MIN[p] / n(p))``. Rail r (cores 8r to 8r+7) carries the parts
  of its own cores, so partition p contributes
  ``n(p, r) x floor(PART_MIN[p] / n(p))`` to it, and a disabled partition or
  one without cores contributes nothing. Rail r fails when the sum of these
  contributions exceeds
  ``(RAIL_CURRENT_LIMIT[r] - RAIL_MARGIN) x RAIL_NOMINAL_VOLTAGE`` in the power
  format (the product shifted right by 9, with the difference saturated at
  zero). The core-to-partition map of the shadow set is used. Because the
  truncation is per core, a contribution lies less than n(p, r) LSB below
  ``PART_MIN[p] x n(p, r) / n(p)``.

Code 11 leaves out the leakage and the level-15 draw of the rail's other
cores, so a rail limit that passes it keeps the minimums only if it also covers
that draw. Otherwise the rail cut scales the guaranteed portions.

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


Fast path
---------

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
~~~~~~~~~~~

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
^^^^^^^^^^^^^^^^^^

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
^^^^^^^^^^^^^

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

The compare of a faulted cycle sets nothing, and this holds for the last
faulted cycle too. After a clear in cycle k (``fault`` low from k+1),
``deep`` and ``shallow`` are low in k+1 and the first own raise comes from
the compare of cycle k+1. A code below ``DROOP_TH2`` at the clear therefore
gives the own stretch and ``deep`` in k+2 and the siblings' stretch in k+3.

A deep droop that outlasts the fault time keeps its stretch until the hold from
the last raise before the fault has run. ``FAULT_TIME`` must exceed
``DROOP_HOLD``, which the commit check enforces.

Reset
^^^^^

While reset is asserted ``stretch`` and ``throttle`` are high, ``deep``,
``shallow``, ``fault``, ``droop_event`` and ``changed`` are low, and no code is
registered. On release the own stretch and own throttle requests behave as if
raised in cycle -1 with a hold of 255, whatever ``DROOP_HOLD`` holds. Stretch is
therefore high in cycles 0 to 254 and falls at the end of cycle 254 at the
earliest, once the code is at or above R2.

Actuator
~~~~~~~~

Output and slow level
^^^^^^^^^^^^^^^^^^^^^

A core at output level L and P-state P has (16 - L)(8 - P) issue slots a
cycle, counted in eighths of a sixteenth of its peak rate. Its slot P-state s
in a cycle is the present P-state (``pstate_current_o``), or the target of its
request when a request is valid and its target is the faster (lower) of the
two. The actuator outputs it as ``slot_pstate_o``, and the ramp limiter counts
every core's slots at it. The level of L at P-state b, taken from P-state a, is
the lowest level L' in 0 to 15 for which (16 - L')(8 - b) <= (16 - L)(8 - a),
and 15 when no level fits.

Any source that lifts the output above the slow level lifts the slow level in
the same cycle, so the two are always equal. One register per core drives both
``throttle`` and ``slow_level_o``. With L its value in cycle k, it moves from
cycle k to k+1 as follows:

1. When a step up from P-state p to p - 1 is issued in cycle k (see P-state),
   the level is raised to the compensating level
   C = 16 - floor((16 - L)(8 - p) / (9 - p)), which is the level of L at p - 1
   taken from p. For example L = 0 at p = 1 gives C = 2. C is at most 15 for
   every L up to 14, and no step up is issued at L = 15.
2. A grant of G slots applied to the core in cycle k (see Grant application)
   lowers the result of step 1 by floor(G / (8 - u)) levels, but not below the
   floor F. Here u is the slot P-state in cycle k, or p - 1 when a step up is
   issued in cycle k, and F is the level at u of the core's ``target_level_o``
   in cycle k, taken from the P-state that stage X read for that target. The
   grant has no effect when the result of step 1 is at or below F.
3. With ``raise_valid_i`` high in cycle k, the result is raised to at least
   ``raise_level_i``.
4. The result is raised to at least the fast source level of cycle k, the
   largest of ``DROOP_LEVEL`` when the agent's ``throttle`` is high,
   ``FAULT_LEVEL`` when its ``fault`` is high, ``trip_level_i``, and
   ``EMERGENCY_LEVEL`` while the emergency is active.

Nothing else moves the level. A step down, and the acknowledge of any request,
leave it alone. The register is 15 in reset.

These rules keep the slots at the slot P-state, (16 - L)(8 - s), from rising
from one cycle to the next except in the cycle after a grant, and then by at
most G. The compensating level offsets the faster slot P-state from the issue
of a step up, the conversion at u rounds toward fewer slots, and a step down
moves s only at its acknowledge, where it can only remove slots. A grant also
never takes the core above the slots of its target level at the P-state that
stage X converted the budget at, that is (16 - F)(8 - u) <= (16 - T)(8 - x)
with T the target level and x that P-state. Because the present P-state is
never faster than s, the slots the core really has are at most those at s.
The actuator asserts both bounds, and that every fall of the level comes from
a grant and is at most its converted size.

Stretch comes from the droop agent alone and does not pass through the
actuator. The actuator reads it only to count available slots.

Emergency
^^^^^^^^^

``emergency_i`` passes a two-flop synchronizer, and ``emergency_o`` is its
output. The emergency is active while ``emergency_o`` or ``critical_i`` is high.
An input first seen high in cycle e gives ``emergency_o`` in e+2 and every core
at ``EMERGENCY_LEVEL`` or above in e+3. ``critical_i`` in cycle k gives the
level in k+1. The assertion checks one cycle, inside the stated bound of four
cycles after the synchronizer output. The level stays after the emergency
ends and comes down only through grants.

Grant application
^^^^^^^^^^^^^^^^^

Grants are counted in slots (``grant_t``, 7 bits), so a grant of G lets the
core issue at most G more slots a cycle. Rule 2 of the output and slow level
converts it to levels when it is applied.

``grant_i`` is latched in every cycle with ``grant_valid_i`` high, and a later
latch before the boundary replaces an earlier one. At the next boundary T the
latched grants start. Core c gets its grant in cycle T + c x w, where w is
``STAGGER`` (0 acts as 1), so its level changes in T + c x w + 1. The spacing
after each application is read in the cycle of that application. A commit at T
takes effect in the spacing after core 1, so core 1 still follows core 0 by the
old ``STAGGER``. Grants not yet applied when the
following boundary arrives are dropped. A boundary with no latch since the one
before applies nothing. A ``grant_valid_i`` in a boundary cycle is latched for
the following boundary, while the set latched earlier starts at this one.
Each grant is converted at the slot P-state of its own cycle. A grant delivered
while a step up was pending therefore keeps its size in levels when the
acknowledge comes before the core's turn, and a grant delivered before a step
up is issued shrinks, rounding down, when it is applied after the issue.

Stage X
^^^^^^^

Stage X turns each core's budget and guaranteed portion into levels with the
candidate powers of the demand rate rule (see Demand rate under stage E). A
level's candidate power counts the slots the core would issue there. For an
under core that is the lower of its demand rate and the level's slots at its
present P-state, taken at its full-rate figure. For a held or filled core it is
the level's slots, taken at its per-slot figure. Stage X searches at the clock
the core runs, so the gain from budget to power does not change with the
P-state.

For core c, every quantity below is the raw integer of its format: p is the
present P-state (``pstate_current_o[c]``), r the demand rate
(``est_i[c].rate``, 1/32768 of the peak rate), leak the calibrated leakage
(``est_i[c].leak``, 1/256 W), f the dynamic figure per offered slot
(``est_i[c].dyn_slot``, 1/4096 W, which is ``dyn_full`` for an under core), and
budget and guaranteed the core's budget and guaranteed portion
(``core_alloc_i[c]``, 1/256 W).

.. code-block:: none

   q     = r          when est_i[c].band is under
         = 2^15       when it is held or filled
   D     = f * (8 - p)
   u(L)  = min(q, 256 * (16 - L) * (8 - p))
   m     = 2 * rev(c mod 16) + 1
   R     = 2^19 * (budget - leak) + 8 * D * m     when budget >= leak, else 0
   G     = 2^19 * (guaranteed - leak)             when guaranteed >= leak, else 0

   budget level = smallest L in 0..15 with f * u(L) <= R, else 15
   guard level  = smallest L in 0..15 with f * u(L) <= G, else 15

rev reverses the order of the four bits. f x u(L) / 2^19 is the dynamic
power at level L in 1/256 W, so every compare is exact. The target level is the
larger of the budget level and the core's full non-budget level (see below).
Because the slots of level 0 are at most 2^15, q = 2^15 makes u(L) the level's
slots at every level, so a held or filled core's candidate has no flat part.

The candidate power is flat from level 0 up to the last level whose slots
reach q, and below that level it falls by one level step,
D / 2^11 in 1/256 W, per level. Because f x u(L) is the lower of
f x q and 256 x D x (16 - L), each search reduces to two compares:

- When f x q <= R, the budget level is 0. An under core keeps level 0 for any
  budget at or above its present power, leak + dyn_full x r / 2^19.
- Otherwise the budget level is the smallest L with
  D x (16 - L) <= floor(R / 256) = 2^11 x (budget - leak) + floor(D x m / 32),
  the first level whose slots fit the budget, and 15 when none fits. A held or
  filled core whose budget covers its present draw, the candidate at its
  present level, keeps that level or a lower one.

The guard level splits in the same way against G. Some consequences that a
model must reproduce:

- For an under core, a rate of 0 gives level 0 for both searches, also with a
  budget below the leakage, because the core then draws its leakage at every
  level. An f of 0 does the same in every band.
- The levels of a held or filled core do not depend on its rate. Its budget
  level is the first level whose slots fit the budget at f, so a budget at or
  above its candidate at level L, leak + f x 2^8 x (16 - L)(8 - p) / 2^19, gives
  level L or lower. Level 0 needs a budget that covers f x 2^8 x 16 (8 - p)
  less the m term, whatever the rate.
- At P-state 0 and a rate of 128.0, u(L) of an under core is the level's slots
  at every level, and its searches are those of a held or filled core with the
  same f. A rate above 128.0 gives the same levels as 128.0.
- At P-state p the slots of level 0 are 16 (8 - p), so an under core whose rate
  is at or above that gets the levels of the second compare alone, like every
  held or filled core.
- The guard level uses the same f and q as the budget level. A held or filled
  core whose guaranteed portion equals its candidate at level L has guard level
  L, and one LSB less gives L + 1, or 15 at level 15.

Leakage cannot be throttled, so a budget below the leakage leaves no room for
the dynamic part and no dither, and only a core that draws no dynamic power
then runs at level 0.

The m term adds m/32 of one level step (8 x D x m against a step of 256 x D)
to the budget room R, and it applies to both compares. Cores with equal budgets
would otherwise all round down together, and at full load the package could
only move in steps of one level on every core (about 10 W on the testbench
plant), far coarser than the 2% band of the package loops. With m odd and
bit-reversed, the cores of every cluster, rail and aligned group of 16 spread
over the whole step, so 16 cores of equal budget draw within one level of one
core of their budgets together. A core whose candidate at a level lies no more than m/32 of a level step above
its budget is given that level. For an under core in its flat part that level
is 0. In every case one core may draw up to 31/32 of a level step above its
own budget. The package loops see that through the
measured power. The guard search has no m term.

Core c is issued in cycle S + c and passes five registered steps. The figures
of the core are registered as read, with q already selected by its band, so
that every product (f x q among them) is formed from registers into registers
in the next step. The compares are registered before the level is picked.

==========================================  ==============================
Step after start in cycle S                 Cycle
==========================================  ==============================
``est_i[c]``, ``core_alloc_i[c]`` and       S + c
P-state of core c read, q selected from
``est_i[c].band`` and f taken from
``est_i[c].dyn_slot``
D, f x q, D x m, 11 D, 13 D and the rooms   S + c + 1
formed
R, G and the other multiples of D formed    S + c + 2
compares of both searches                   S + c + 3
full non-budget level of core c read,       S + c + 4
levels picked
``target_level_o``, ``guard_level_o``       S + 36, every core together
``done_o`` (one cycle)                      S + 36
==========================================  ==============================

The stage thus ends 36 cycles after its start, equal to its worst case, and
the actuator asserts that ``done_o`` follows an unaborted start by exactly 36
cycles. An abort before the results land leaves both outputs unchanged and
gives no done. An abort in the start cycle cancels the start. Both outputs are
15 in reset. The P-state read for each core is kept with its target and lands
with it, for the floor of rule 2 of the output and slow level. It is 0 in
reset.

Non-budget level
^^^^^^^^^^^^^^^^

Two non-budget levels are registered every cycle from the inputs of cycle k.
Both are 15 in reset.

- The full level is the largest of ``thermal_level_i``, ``trip_level_i``,
  ``EMERGENCY_LEVEL`` while the emergency is active, ``FAULT_LEVEL`` while the
  agent is faulted, and 15 when the core is parked (``PART_ENABLE[CORE_PART[c]]``
  is 0 in the active configuration). Stage X takes it for the target level.
- ``nonbudget_level_o``, which caps the estimator's demand, is the same except
  that the shared-resource part, the larger of ``thermal_level_i`` and
  ``trip_level_i``, is first limited to g - 1 with g the core's
  ``guard_level_o`` in cycle k (to 0 when g is 0).

Level g - 1 is the highest level at which the core's candidate power is above
its guaranteed portion, because the candidate power never rises with the level
and g is the lowest level at which it fits. A rail or hotspot level therefore
never caps the demand below the guaranteed portion. Without the limit a capped
demand lowers lo, which lowers the guaranteed portion and raises the guard
level at the next interval, and the neighbour of a power virus ratchets down
interval by interval.

With the demand rate, g is 0 for an under core whose present power fits its
guaranteed portion, so rail and hotspot levels do not cap its demand at all.
For an under core that issues fewer slots than level 0 gives, g - 1 can lie in
the flat part of its candidate power, where the core is not slowed at all. A
held or filled core has no flat part. Its g is the first level whose slots fit
its guaranteed portion, so g - 1 is a level above its guaranteed portion and
the demand is never capped below it. The keep level of the shared-resource
order (``keep_level()``) is the same g - 1, and it needs no change of
definition, because it rests only on g being the lowest fitting level.

Levels and power
^^^^^^^^^^^^^^^^

Every place in the design that turns a level into power or power into a
level is listed below, together with the places that work on levels in slots
only, which need no change for the demand rate. Only the demand cap counts
slots at the firmware P-state. The other conversions work on levels the core
runs at, so they use the P-state it runs at.

.. list-table::
   :header-rows: 1
   :widths: 20 22 26 32

   * - Conversion
     - Block
     - P-state
     - Demand rate
   * - Budget level
     - ``hrt_actuator_search``
     - Present, because the budget becomes the level the core runs at
     - Follows the rule (stage X above), with f and q chosen by the core's
       band
   * - Guard level
     - ``hrt_actuator_search``
     - Present, so that the keep level holds the guaranteed portion in drawn
       power
     - Follows the rule with the same f and q, without the m term
   * - Demand cap by the non-budget level
     - ``hrt_activity_estimator``, ``hrt_estimator_post``
     - Firmware pf, so that a step of the policy leaves the slots of the
       demand in place (see Demand rate under stage E)
     - Follows the rule (stage E)
   * - Shared-resource limit g - 1 of ``nonbudget_level_o``
     - ``hrt_actuator_levels``
     - Present, through the guard level. A step down can only lower g, so it
       never lowers the demand cap
     - Follows through the guard level, so the RTL is unchanged
   * - Keep level
     - ``keep_level`` in ``hrt_pkg``, rail guard, thermal levels
     - Present, through the guard level
     - Follows through the guard level, so the RTL is unchanged
   * - First-stage raise of the rail trip
     - ``hrt_rail_guard``
     - Present, because it forecasts the live draw that the raise removes
     - Takes a core raised to its keep level as removing its live excess.
       With the rule the candidate power at the keep level is within one
       level step of the guaranteed portion whenever the guard level fits, so
       the RTL is unchanged
   * - Hotspot steps
     - ``hrt_thermal_levels``
     - None, levels only
     - None needed. The loop output is a level headroom on temperature, never
       a power, but a level in the flat part of a core's candidate power cools
       nothing and the loop integrates through it
   * - P-state high and relief windows
     - ``hrt_actuator_pstate``
     - Present and one faster, which define the policy
     - None needed. Both compare the slots of the target level at two
       P-states
   * - Compensating level, grant floor
     - ``hrt_actuator_levels``
     - Slot P-state and the P-state stage X read, slots only
     - None needed. Both convert slots between P-states
   * - Reclaim, slack, grants and clamp
     - ``hrt_ramp_limiter``
     - Present, slots only
     - None needed. Usage, caps and grants are all in slots
   * - Throttled-cycle and energy counters
     - ``hrt_monitor``
     - None
     - None needed. Energy is charged from the estimate, throttle cycles from
       the level

Available slots
^^^^^^^^^^^^^^^

Every cycle core c has (16 - L) x (8 - P) slots, with L its output level and P
its acknowledged P-state in that cycle. A cycle in which the core's stretch
request (``droop_i[c].stretch``, the port's ``stretch``) is high has none, because
the core's clock does not run at its full rate then. At a boundary T,
``avail_o[c]`` takes the sum over the cycles from the previous boundary to T-1,
saturated at 2^23 - 1,
and holds it from T+1 until the next boundary. The slots of cycle T count in the
new window. The first window after reset starts in cycle 0, and ``avail_o`` is 0
until the first boundary.

P-state
^^^^^^^

The policy runs at each boundary T with the configuration active in T. It
reads the core's target level L (``target_level_o``), the level that its budget
and its non-budget limits ask for, and not the output level, which the grants
and the boundary clamp of the ramp limiter move within every window. With p
the present P-state:

- A window is high when L was at or above ``PSTATE_LEVEL`` in every cycle from
  the previous boundary to T-1.
- A window is one of relief when (16 - L)(8 - p) >= (19 - ``PSTATE_LEVEL``)(9 - p)
  held in every one of those cycles, that is, when the slot rate of the target
  would still be that of three levels below ``PSTATE_LEVEL`` one P-state faster.
- The part window after reset is neither.

Two counts per core go up by one (to at most 15) for each high and each relief
window, and restart at 0 after any other window.

When no request is pending in cycle T:

- A step down is due when the high count is at least
  ``PSTATE_DOWN_INTERVALS`` (0 acts as 1) and the P-state is below 7.
- The firmware target is slower when ``PSTATE_TARGET[c]`` is above the present
  P-state.
- If either holds, the request is the larger of the present P-state plus one
  (for a step down) and the firmware target (when slower).
- Otherwise, when the relief count is at least ``PSTATE_UP_INTERVALS`` (0 acts
  as 1) and the present P-state is above the firmware target, a step up is
  due and the request is the present P-state less one. The step up is
  withheld when the output level in T is 15, because no level can offset it.
  No request is made then, and the counts go on as if none had been due, so
  the step up is tried again at every later boundary.
- Both counts restart at 0 when a request is made.

A step up never raises the issue capacity of the core by itself. Its
compensating level (rule 1 of the output and slow level) is in the output from
T+1, the first cycle of the request, so the core never runs a cycle at the new
P-state with the old level. The core comes back down to its target only
through grants of the ramp limiter, which are charged against ``RAMP_STEP``
and bounded by the target level converted to the slot P-state. We chose this
over the other rules considered:

- Holding step ups off while a core carries a trip, hotspot or rail-guard
  level, or while its rail budget binds, protects the rail but leaves every
  other step up outside the ramp step. At level 0, 32 cores stepping up
  together add 64 sixteenths on top of the grants.
- Charging the rise against the budget left at the boundary still lets the
  core run above its budget until the next stage X, because its target
  level was computed at the old P-state. It also needs the ramp budget in
  the policy at T.

Without the rule, a step up from P-state p raises the issue rate of a core by
1/(8 - p) at once, with no grant and unseen by the rail guard's prediction.

Because stage X converts budgets at the present P-state, a step leaves the
core's power at its budget once the next stage X has run, and a core under a
cap goes on finding relief windows once the cap is lifted. The margin of three
levels covers the rounding of stage X, so a step up cannot by itself bring the
target back to ``PSTATE_LEVEL`` and the policy does not cycle between two
P-states under a steady budget. With ``PSTATE_LEVEL`` below 4 no window is one
of relief, and a lowered P-state stays until reset.

A request raises ``pstate_valid`` in T+1 with ``pstate_target`` stable. Both
hold until ``pstate_ack`` is high with the request valid. After an acknowledge
in cycle a, ``pstate_valid`` is low and ``pstate_current_o`` equals the target
from a+1. An acknowledge without a request is ignored. When the request is
first valid in cycle v and no acknowledge comes in cycles v to v+N-1, with
N = ``PSTATE_TIMEOUT``, ``pstate_timeout_o`` pulses in v+N and the request
stays valid. N = 0 disables the flag. N is the ``PSTATE_TIMEOUT`` active in
each cycle, so a commit that raises N above the cycles already waited gives a
further pulse at v + N. In reset no request is valid and the
present P-state is 0.

Where requests meet
~~~~~~~~~~~~~~~~~~~

============================================  ============================================================
Requests in one cycle                         Outcome
============================================  ============================================================
Commit and a code compare                     The compare uses the thresholds active in its own cycle
Raise and the end of a hold                   The raise wins, and the hold restarts
Fault and a droop raise                       The raise counts and its hold is finished after the fault
Grant application and ``raise_valid_i``       The grant is applied first, then the raise, then the fast
                                              sources, so the largest of the three stands
Grant application and a fast source           The source wins, and the slow level keeps the raised value
Grant application and a step-up issue         The level is raised to the compensating level first, and
                                              the grant, converted at the new target, is applied to it
Grant application and a P-state acknowledge   The grant is applied, converted at the slot P-state of the
                                              cycle. The acknowledge moves no level
Step up due and output level 15 at T          The step up is withheld and the counts go on
``grant_valid_i`` and a boundary              The new set waits for the following boundary
Stage X start and abort                       The abort wins and the stage does not run
P-state acknowledge and a boundary            The acknowledge completes, and no new request is made at
                                              that boundary
============================================  ============================================================

Verification
~~~~~~~~~~~~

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
or an assertion.

The actuator's unit testbench (``dv/unit/actuator``) compares every output in
every cycle with a model of this section. Its stage X case ``stage_x_rate``
puts core c at P-state c mod 8 and checks hand-computed levels for a rate below
the slots of level 0, a rate at them, the full rate, a rate of 0 and a
guaranteed portion under the leakage, then random figures against the search
recomputed in watts.

Configuration and sequencing
----------------------------

The configuration unit is the only APB4 slave of the block. It holds three
copies of the configuration: the shadow set that firmware writes, the active
set that every unit uses, and the window set that the interval stages use for
the window that has just ended. The sequencer divides time into control
intervals and walks the stages of each interval in order under a watchdog.

Configuration struct
~~~~~~~~~~~~~~~~~~~~

The shadow and active sets are one struct, ``hrt_cfg_t``, made of member
structs. Each member holds the fields that one unit reads, under the names of
their registers in lower case, so the active ``DROOP_TH1`` is
``cfg.droop.droop_th1``. A member gathers its fields from wherever their
registers sit, so the grouping changes neither the register map nor the
commit. Each member type is in ``hrt_pkg``.

.. list-table::
   :header-rows: 1

   * - member
     - type
     - fields
     - taken whole by
   * - ``sequencer``
     - ``hrt_sequencer_cfg_t``
     - ``interval``, ``wd_limit``
     - sequencer, commit check
   * - ``droop``
     - ``hrt_droop_cfg_t``
     - ``droop_th1``, ``droop_th2``, ``droop_hyst1``, ``droop_hyst2``,
       ``droop_hold``, ``code_valid_min``, ``code_valid_max``, ``fault_time``,
       ``stuck_time``, ``fault_clear_time``
     - droop agents
   * - ``estimator``
     - ``hrt_estimator_cfg_t``
     - ``issue_event``, ``cap_tol_shift``, ``fill_runs``, ``blame_weight``, ``leak_table``,
       ``leak_v_base``, ``leak_v_shift``, ``leak_t_base``, ``leak_t_shift``
     - activity estimator
   * - ``model``
     - ``hrt_model_cfg_t``
     - ``est_offset``, ``est_scale``, ``est_weight``, ``est_bias``
     - the window set copy (the estimator reads them from the window set)
   * - ``calibration``
     - ``hrt_calibration_cfg_t``
     - ``cal_gain_min``, ``cal_gain_max``, ``cal_gain_step``,
       ``cal_offset_max``, ``cal_offset_step``, ``cal_settle``
     - calibration
   * - ``limit``
     - ``hrt_limit_cfg_t``
     - ``pl1_limit``, ``pl2_limit``, ``reserve``, ``pl1_shift``,
       ``pl2_shift``, ``pl1_kp``, ``pl1_ki``, ``pl2_kp``, ``pl2_ki``,
       ``rail_current_limit``, ``dropout_timeout``, ``rail_nominal_voltage``
     - limit controller, field by field
   * - ``rail``
     - ``hrt_rail_cfg_t``
     - ``rail_kp``, ``rail_ki``, ``rail_budget_max``, ``trip_level``,
       ``trip_step``, ``rail_margin``, ``rail_model_a``, ``rail_model_b``,
       ``rail_ahead_a``, ``rail_ahead_b``, ``rail_ahead_shift``,
       ``rail_load_gain``, ``rail_load_offset``, ``rail_correct_shift``,
       ``rail_bias_shift``, ``rail_rise``
     - limit controller, each rail guard
   * - ``thermal``
     - ``hrt_thermal_cfg_t``
     - ``sensor_hotspot``, ``sensor_enable``, ``temp_valid_min``,
       ``temp_valid_max``, ``temp_stale_time``, ``thermal_limit``,
       ``thermal_margin``, ``critical_limit``, ``thermal_kp``, ``thermal_ki``,
       ``hotspot_safe_level``
     - thermal limiter
   * - ``partition``
     - ``hrt_partition_cfg_t``
     - ``core_part``, ``part_enable``, ``part_weight``, ``part_min``,
       ``part_cap``
     - allocator
   * - ``ramp``
     - ``hrt_ramp_cfg_t``
     - ``rate_scale``, ``part_allowance``, ``ramp_step``, ``ramp_headroom``,
       ``core_rate_limit``, ``blame_count``, ``blame_intervals``,
       ``penalty_shift``, ``penalty_intervals``
     - ramp limiter
   * - ``actuator``
     - ``hrt_actuator_cfg_t``
     - ``droop_level``, ``fault_level``, ``emergency_level``, ``stagger``,
       ``pstate_target``, ``pstate_level``, ``pstate_down_intervals``,
       ``pstate_up_intervals``, ``pstate_timeout``
     - actuator

A unit that reads every field of a member takes it whole on its port
``cfg_i``, whose type is the unit's parameter ``cfg_t`` with the member type
of ``hrt_pkg`` as its default. A unit takes a field of another member, or a
part of a member, as a port of its own named after the field:

- the actuator takes ``core_part`` and ``part_enable`` beside its member,
- the ramp limiter takes ``core_part`` and ``part_enable`` beside its member,
  and hands its grant block ``core_part``, ``part_enable``,
  ``core_rate_limit``, ``part_allowance`` and ``penalty_shift`` and its blame
  block ``core_part``, ``blame_count``, ``blame_intervals`` and
  ``penalty_intervals``,
- the limit controller takes the ``limit`` fields it reads and the ``rail``
  member (``rail_cfg_i``), and hands each rail guard the ``rail`` member, its
  own element of ``rail_current_limit`` (``current_limit_i``) and
  ``rail_nominal_voltage`` (``nominal_voltage_i``), which the rail model and
  the live-excess ranking read,
- the commit check takes the ``sequencer`` member and the 23 fields it checks,
  ``estimator.cap_tol_shift`` among them,
- the monitor takes nothing from the active set.

The window set copies ``sequencer.interval``, the ``model`` member,
``ramp.rate_scale`` and ``partition.core_part``, and ``hrt_win_t`` keeps its
fields. No unit takes the window set whole. A unit takes each field it reads
as a port named after the field with a ``win_`` prefix (``win_interval_i``):

=========================  =====================================================
Unit                       Window set fields
=========================  =====================================================
Activity estimator         ``interval``, ``est_offset``, ``est_scale``,
                           ``est_weight``, ``est_bias``, ``rate_scale``
Ramp limiter               ``rate_scale``, for stage R
Monitor                    ``interval`` and ``core_part``, handed on to
                           ``hrt_monitor_counters``
=========================  =====================================================

Cycle t is the cycle between rising edges t and t+1. An input in cycle t is
sampled at edge t+1, and an output in cycle t is valid from edge t. Cycle 0 is
the first cycle in which the internal reset is released.

APB timing
~~~~~~~~~~

Every transfer starts with a setup cycle S, followed by access cycles A1, A2
and so on. The port decodes the address in S, so ``pslverr`` is decided from
the pending and lock state of cycle S.

=========================================  =====================  ============================
Access                                     ``pready`` high in     Effect
=========================================  =====================  ============================
Write to a control or shadow register      A1 (no wait state)     Register written at the end
                                                                  of A1
Read of a control, shadow or status        A2 (one wait state)    Value of cycle S
register
Access to an unmapped or read-only         A1 for a write, A2     ``pslverr`` high, no effect,
address                                    for a read             ``prdata`` zero
Access to 0x1000 to 0x1FFF                 M + 1                  As the monitor answers
=========================================  =====================  ============================

For the monitor range the register bus request is valid from A1 until the
monitor answers. M is the cycle in which the monitor raises ``ready``, so a
monitor that answers k cycles after A1 gives k + 1 wait states. The read data
and the error are registered from the monitor's answer, and ``pslverr`` is the
monitor's ``error``.

The read path is a two-level registered mux. The first level picks one word in
each 32-word block from the setup address, and the second picks the block in
A1. A status register therefore shows ``status_i`` as it was in cycle S.

Write data and strobes are taken in A1. Each byte lane is written only when
its ``pstrb`` bit is set, and bits above a register's field width are dropped.
``pready`` is low while the internal reset is asserted, and a transfer whose
setup cycle is cycle 0 is served normally. An access phase that does not
follow a setup phase is never answered.

Errors
^^^^^^

``pslverr`` is returned in exactly these cases, with no effect on any
register:

- an address that is not in the register map (0x0014 to 0x00FF, 0x0688 to
  0x07FF, the gaps of the status range, 0x0C00 to 0x0FFF and 0x2000 up)
- a write to ``ID``, ``VERSION``, ``COMMIT_STATUS`` or a status register
- a write to a shadow register or to ``COMMIT`` while a commit is pending
- a write to a register whose lock bit is set
- an error answer from the monitor

A read of ``COMMIT`` returns zero without an error. A write to ``COMMIT`` with
bit 0 clear, or with ``pstrb[0]`` clear, does nothing and returns no error.

Locks
^^^^^

``LOCK`` is write-one-to-set through byte lane 0 and cleared only by reset.
Writing zeros never clears a bit. A set bit refuses writes to the shadow
registers it protects.

===  ===========================================
Bit  Protected registers
===  ===========================================
0    ``PL1_LIMIT``
1    ``PL2_LIMIT``
2    ``RESERVE``
3    ``RAIL_CURRENT_LIMIT`` (all four elements)
4    ``THERMAL_LIMIT`` and ``CRITICAL_LIMIT``
===  ===========================================

Commit timing
~~~~~~~~~~~~~

Let w be the cycle A1 of a write of 1 to ``COMMIT`` bit 0. The shadow set at
the end of cycle w is the set that is checked and later applied. The result
cycle is R = w + 54.

==============================  ================================================================
Cycle                           Event
==============================  ================================================================
w + 1                           ``COMMIT_STATUS`` [0] pending set, [1] clear. Shadow and
                                ``COMMIT`` writes whose setup cycle is w + 1 or later are refused.
w + 1 to w + 53                 The check runs. [0] reads 1 and [1] reads 0, and [7:4], [8] and
                                [9] keep the values of the previous outcome.
R = w + 54, rejected            ``commit_reject_o`` pulses with ``reject_code_o``. Pending clears,
                                ``COMMIT_STATUS`` shows the code in [7:4] and sets [8], clears [9].
R = w + 54, accepted            ``COMMIT_STATUS`` [1] set, the commit waits for a boundary.
T, the first boundary at or     The shadow set is copied to the active set at the end of T, after
after R                         the window set has taken the old active values.
T + 1                           New active set on ``cfg_o``. ``commit_applied_o`` pulses, pending
                                and [1] clear, [9] set, [8] clears.
==============================  ================================================================

A read whose setup cycle is S returns the ``COMMIT_STATUS`` bits of cycle S.
The reason code in [7:4] is kept until the next rejection or a reset. The
reset configuration passes the check.

Boundaries near the check follow these rules:

- A boundary in any cycle from w to R - 1 = w + 53 does not apply the commit,
  which waits for the next boundary. This includes a ``COMMIT`` write whose A1
  is itself a boundary cycle, and a boundary in w + 53, the last cycle of the
  check.
- A boundary in R applies an accepted commit. In R the status reads [0] and
  [1] set, the copy happens at the end of R and ``commit_applied_o`` pulses in
  R + 1.
- A rejection in R is not affected by a boundary in R. The active set is not
  copied and only ``commit_reject_o`` pulses.
- A boundary during the check changes nothing in it, because the check reads
  only the shadow set.

Check schedule
^^^^^^^^^^^^^^

The check reads the shadow set directly throughout, which is sound because it
is frozen while the commit is pending. Its steps are numbered from 0 in cycle
w + 1.

==============  ====================================================================
Steps           Work
==============  ====================================================================
0 to 16         Partition walk. The cores of partition p are counted in step 2p
                and the reciprocal of the count is registered. One 20 x 13
                multiplier forms the enabled minimum times the low half of the
                reciprocal in step 2p + 1, where the minimum is also added to the
                total of the reserve and the minimums and compared with its cap. In step 2p + 2 the
                multiplier forms the high half product plus the upper bits of the
                low one, which gives the core share.
17 and 18       Idle.
19 to 51        Core walk. Core c's share is added to its rail's total in step
                19 + c. The multiplier forms rail r's room in step 20 + 8r, and the
                total of rail r is compared with it in step 27 + 8r.
51              The reason is picked from the registered field compares, the
                reserve, the total against both limits, and the rail compares.
==============  ====================================================================

The check's own result is registered at the end of step 51 (cycle w + 52),
and the commit state takes it at the end of w + 53, which gives R = w + 54.

The field compares of codes 3 to 5 and 7 to 10, the floor of code 8 included,
are formed from the shadow set in cycle w and registered with the start of
the check, so the floor of code 8 adds no step to the check.

The check takes the first failing reason in the order RESERVE, MIN_SUM, then
codes 3 to 11. MIN_SUM is found by adding the enabled minimums to the reserve
and comparing the total with ``PL1_LIMIT`` and ``PL2_LIMIT``, which is the
rule of the table whenever RESERVE passes. The total is 24 bits wide, so it
cannot overflow.

The core share ``floor(PART_MIN / n)`` is formed without a divider, as
``(PART_MIN x R(n)) >> 25`` with the constant ``R(n) = ceil(2^25 / n)`` for
n from 1 to 32. The error ``R(n) x n - 2^25`` is below 32, so for every
20-bit minimum the scaled product exceeds ``PART_MIN / n`` by less than 1/n
and the result is exactly ``floor(PART_MIN / n)``. The product is formed from
the two 13-bit halves of ``R(n)`` without loss, so the rail rule above is
computed as stated. ``ISSUE_EVENT`` is 4 bits wide and can never exceed 15, so
code 10 has no hardware compare for it.

Window set
^^^^^^^^^^

At every boundary T the window set (``INTERVAL``, ``EST_OFFSET``,
``EST_SCALE``, ``EST_WEIGHT``, ``EST_BIAS``, ``RATE_SCALE``, ``CORE_PART``) is
copied from the active set at the end of T. Both ``win_o`` and ``cfg_o`` change
together from T + 1, and after a commit at T the window set holds the values
that were active before it for one interval.

Sequencer timing
~~~~~~~~~~~~~~~~

The interval timer counts from cycle 0. The first boundary is cycle 512, one
reset-default interval after release. Each later boundary comes ``INTERVAL``
cycles after the previous one, where ``INTERVAL`` is the active value from
the cycle after that previous boundary. A commit applied at boundary T with a
new interval therefore sets the length of the window that starts at T.

=============================  ===================================================
Signal                         Timing
=============================  ===================================================
``seq_o.t0``                   One cycle at each boundary T
``seq_o.pre_t0``               One cycle at T - 8
``interval_count_o``           Counts boundaries since reset, new value from T + 1
``seq_o.start[E]``             T + 1, for the estimator and the thermal limiter
``seq_o.start[s]``, s after E  One cycle after the cycle in which stage s - 1
                               ended
``seq_o.abort``,               The same one-cycle pulse, see below
``watchdog_o``
``watchdog_stage_o``           Set with the abort and held until the next abort
``stage_cycles_o[s]``          Updated in the cycle after stage s ends
=============================  ===================================================

Stage E ends in the cycle in which the later of ``done_i[E]`` and
``thermal_done_i`` arrives, in either order or together. Every other stage ends
with its own ``done_i``. A stage started in cycle a that ends in cycle d
reports d - a in ``stage_cycles_o``. A ``done_i`` outside its running stage is
ignored. With no waiting the chain takes the sum of the stage times plus six
cycles, so a sequence fits when that sum is at most ``INTERVAL`` - 7.

Watchdog
^^^^^^^^

A stage started in cycle a with limit L = ``WD_LIMIT[s]`` may end up to cycle
a + L. If it has not ended by then, ``seq_o.abort`` and ``watchdog_o`` pulse in
cycle a + L + 1 with ``watchdog_stage_o`` = s, and the stage reports L + 1
cycles, saturated at 511.

A sequence must end with the done of stage R no later than the cycle before the
next boundary. Otherwise the abort pulses in the boundary cycle itself.
``watchdog_stage_o`` is the stage running at that point, which reports the
cycles it ran up to the boundary. When a stage other than R ends in the cycle
before the boundary, the stage that would have started in the boundary cycle
is reported instead, and it is not started.

After an abort no stage starts until the next boundary, and stages that were
not reached keep the figures of their last run. A new sequence starts at
T + 1 as usual, also when the abort came in the boundary cycle T. A stage whose
watchdog expires in the boundary cycle gives one abort, not two.

Activity estimator and calibration
----------------------------------

The activity estimator (``hrt_activity_estimator``) counts the activity events
of every core over each window and, in stage E, turns the counts into a raw
power estimate, a calibrated leakage figure, a fill band, a full-rate dynamic
figure, a dynamic figure per offered slot and a demand per core. The calibration unit (``hrt_calibration``) runs in stage C and
keeps a gain and an offset per rail that bring the estimates of the rail's
eight cores in line with the regulator energy.

The estimator arithmetic follows the fixed-point model of the reference paper
"In-filter Computing For Designing Ultra-light Acoustic Pattern Recognizers"
(section "FPGA Implementation of our SVM classifier"). The windowed event
counts are standardized by an offset and a scale that are computed offline,
multiplied by weights and summed with a bias, and one pipeline per cluster is
shared by its four cores.

The estimator is split over six files: ``hrt_activity_estimator`` (control,
boundary latches, staging), ``hrt_estimator_counters``, ``hrt_estimator_mac``
and ``hrt_estimator_scale`` (one of each per cluster, the last with two
``hrt_divider`` lanes side by side), and ``hrt_estimator_post`` and
``hrt_estimator_leakage`` (one of each for the die).

Ports
~~~~~

.. list-table:: ``hrt_activity_estimator``
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``win_interval_i``, ``win_rate_scale_i``
     - in
     - N and s of the window set (Outputs below), read during stage E for the
       demand rate, the full-rate factor and the per-slot factor
   * - ``win_est_offset_i``, ``win_est_scale_i``, ``win_est_weight_i``,
       ``win_est_bias_i``
     - in
     - the model coefficients of the window set (Dynamic power below), read
       during stage E
   * - ``events_i``
     - in
     - 16 events of 2 bits per core, counted every cycle
   * - ``avail_i``
     - in
     - available slots of the ended window, read during stage E for the band
       and the per-slot factor
   * - ``nonbudget_level_i``
     - in
     - sampled at start
   * - ``pstate_i``
     - in
     - the actuator's ``pstate_current_o``, sampled at start
   * - ``pstate_target_i``
     - in
     - ``cfg.actuator.pstate_target`` (``PSTATE_TARGET``), sampled at start for
       the demand
   * - ``slow_level_i``
     - in
     - the actuator's ``slow_level_o``, sampled in the boundary cycle
   * - ``grant_valid_i``, ``grant_i``
     - in
     - the ramp limiter's grants, latched on ``grant_valid_i`` and taken at
       the boundary (Demand rate below)
   * - ``core_rate_limit_i``
     - in
     - ``cfg.ramp.core_rate_limit``, sampled at start
   * - ``rail_voltage_i``, ``hotspot_temp_i``
     - in
     - sampled at start, cluster k uses rail k/2 and hotspot k
   * - ``cal_gain_i``, ``cal_offset_i``
     - in
     - sampled at start, from the previous calibration
   * - ``est_o``
     - out
     - all fields written at the clock edge that raises ``done_o``, 0 in reset
       (``band`` under) except ``rate``, which is 128.0 (``0x8000``)
   * - ``issue_live_o``
     - out
     - registered running count of ``cfg.estimator.issue_event`` in the present window
   * - ``activity_o``
     - out
     - registered sum over events of count times ``cfg.estimator.blame_weight``
   * - ``done_o``
     - out
     - one-cycle pulse, 87 cycles after start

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
   * - ``step_o``
     - out
     - move of the prediction at the rail's level made by the last update,
       new from the cycle after ``done_o``, the cycle in which stage L
       starts, reset to 0
   * - ``done_o``
     - out
     - one-cycle pulse, 13 cycles after start

Event counters
~~~~~~~~~~~~~~

Every core has 16 counters of ``COUNT_W`` = 18 bits. A counter adds its event
input every cycle. At ``seq.t0`` the running count is copied to the window
count and the counter restarts with the event of the t0 cycle, so that event
counts in the new window. The longest window is 65,535 cycles at 3 counts a
cycle, which is 196,605 and below 2^18. A counter that would pass
2^18 - 1 holds there. This can only happen if boundaries stop arriving.

``issue_live_o[c]`` is registered from the next value of the counter selected
by ``cfg.estimator.issue_event``, so it equals that counter. The issued count of the
ended window (``est_o.issued``) is taken from it at t0, which is before a
commit can change ``cfg.estimator.issue_event``.

``activity_o[c]`` is the sum over the 16 events of the event input times
``cfg.estimator.blame_weight[e]``, registered once. It is at most 16 x 3 x 15 = 720, which
fits ``ACTIVITY_W`` = 10 bits.

Stage E
~~~~~~~

All quantities below are integers in the units of their format. Rounding is
round half up, written ``round(x) = floor(x + 1/2)``, and ``sat[a, b]`` clamps
to the range.

Dynamic power
^^^^^^^^^^^^^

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
^^^^^^^

Cluster k uses the voltage v of rail k/2 and the temperature t of hotspot k,
both sampled at start. ``rail_voltage_o`` follows the port by two cycles, so
the window closed at boundary T uses the last valid sample of the rail at
``vr_i`` in a cycle up to T - 1, and a sample in cycle T counts for the next
window. On each axis the breakpoints are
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

Demand rate
^^^^^^^^^^^

Every core's estimate carries a demand rate (``est_o.rate``, ``rate_t``), the
issued slots per cycle that the core asks for, in 1/128 of its peak (3
instructions a cycle at P-state 0) with 8 fraction bits, so the full rate is
128.0. The demand rate is the core's remembered rate M, which is control state
and is 128.0 in reset, so a core cut from reset asks for its full rate.

The rule depends on how full the core's cap was in the window. The fill is the
issued slots over the available slots ``avail_i``, which count only the cycles
in which the core's clock ran unstretched (see Available slots under the
actuator), so a stretch does not read as a light load. With the tolerance
t = 2^-``CAP_TOL_SHIFT``, each window falls in one of three bands
(``est_o.band``):

- *Under*, fill below 1 - 2t. The cap did not hold the core. Its rate is the
  issue rate of the window, and M takes it.
- *Held*, between the two thresholds. Nothing can be told from the window. M
  stands, the core gets no grant and is not reclaimed.
- *Filled*, fill at or above 1 - t/2. The cap held the core, and it may get
  grants. When its cap, counted with the grants handed out but not yet
  applied, is at or above M, M steps to that cap plus ``CORE_RATE_LIMIT``
  levels at its P-state, at most the full rate, so demand and grants rise
  together at the ramp's pace. When the cap is below M, M stands, except that
  after ``FILL_RUNS`` filled windows in a row M takes the same step above
  itself, so a core whose work grew while it was cut cannot keep a stale rate
  for good.

A window with no available slots (every cycle stretched) is held. The run of
filled windows is counted per core. It is cleared by an under or held window
and by every step of M, and it is 0 in reset.

The cap of the filled rule is the core's slow level in the boundary cycle T
(``slow_level_i``, before any grant of T is applied) plus the grant latched for
T (``grant_i``), both in slots at the P-state sampled at start. The estimator
latches ``grant_i`` in every cycle with ``grant_valid_i`` high and takes the
latch at T, like the actuator. A ``grant_valid_i`` in the boundary cycle counts
for the following boundary, and a boundary with no latch since the one before
takes a grant of 0, so an aborted sequence hands out nothing.

Every core's estimate also carries a dynamic figure per offered slot
(``est_o.dyn_slot``). For a held or filled core it is its calibrated dynamic
estimate scaled from its available slots to the full rate. A cut core issues
only part of the slots a level leaves it, and this figure carries that fill.
For an under core, and a core with no available slots, it is the full-rate
figure ``dyn_full``.

Every conversion between a level and power uses the slots that the core would
issue at that level, S(L, p) = 2^8 (16 - L)(8 - p) in the rate format at
P-state p. An under core keeps its whole power until a level leaves it fewer
slots than its rate, and a held or filled core is taken to use the slots a
level gives it at its present fill:

.. code-block:: none

   under core:            dyn(L) = dyn_full x min(r, S(L, p)) / 2^15
   held or filled core:   dyn(L) = dyn_slot x S(L, p) / 2^15

Both are the single form min(dyn_full x r, dyn_slot x S(L, p)) / 2^15 for the
demand, because an under core has ``dyn_slot`` = ``dyn_full``. In stage X the
held or filled candidate has no flat part, so the candidate of such a core at
its present cap is its estimate, and no budget level gives it more slots than
its demand rate needs. The conversions that follow this rule are the demand
cap of stage E (below), and the budget level and the guard level of stage X.

The demand counts the slots at the firmware P-state pf, the fastest P-state
the policy may step the core up to, and not at its present P-state. A step of
the P-state policy therefore leaves the slots of the demand where they were,
and stage X converts the core's part of its partition's share at the new
P-state. For a held or filled core the per-slot figure follows the available
slots, so the dynamic figure at zero counts still raises the demand by
1/(7 - p) of itself on a step down from p. Counted at the present P-state,
every step down of a core under a binding share would lower its part, which
raises its target level and gives it more high windows, so a core left one
level above identical siblings steps down alone to P-state 7 and stays there.

Outputs
^^^^^^^

For core c, g is the gain (UQ2.14) and o the offset (``spower_t``) of its rail,
N = ``win.interval``, s = ``win.rate_scale``, A = ``avail_i[c]``, h = 16 -
``nonbudget_level_i[c]``, p = ``pstate_i[c]``, pf = ``PSTATE_TARGET[c]`` of
the active set, both sampled at start, k = ``cfg.estimator.cap_tol_shift``,
and ``issued`` the window count of the issue event (``est_o.issued``). L0 is
``slow_level_i[c]`` in the boundary cycle and G0 the grant taken at that
boundary (above). The remembered rate M is ``est_o[c].rate`` as it stood before
the start, and n the run count before the start. An aborted stage E leaves M
and n unchanged.

.. code-block:: none

   estimate    = sat[0, 2^20 - 1]( round(dynamic * 2^-4) + leak )
   leak_cal    = sat[0, 2^20 - 1]( round( g * leak * 2^-14 + o / 8 ) )

   X           = 3A
   band        = held      when A = 0
               = filled    when 128 * issued >= X - (X >> (k + 1))
               = under     when 128 * issued <  max(0, X - 2 * (X >> k))
               = held      otherwise

   issue_rate  = sat[2^8, 2^15]( round( issued * s * 2^-9 ) )
   cap         = 2^8 * ( (16 - L0) * (8 - p) + G0 )
   step        = 2^8 * CORE_RATE_LIMIT * (8 - p)
   runs        = max(1, FILL_RUNS)
   rate, n'    = issue_rate, 0                     when under
               = M, 0                              when held
               = min(2^15, cap + step), 0          when filled and cap >= M
               = min(2^15, M + step), 0            when filled, cap < M and n + 1 >= runs
               = M, min(15, n + 1)                 otherwise (filled)

   ratio       = floor( 2^31 / issue_rate )
   factor      = round( g * ratio * 2^-14 )
   dyn_full    = sat[0, 2^24 - 1]( round( dynamic * factor * 2^-16 ) )

   slot_ratio  = min( 2^24 - 1, floor( 2^23 * N / A ) )      when A != 0
   slot_factor = round( g * slot_ratio * 2^-14 )
   dyn_slot    = sat[0, 2^24 - 1]( round( dynamic * slot_factor * 2^-16 ) )   when held or filled and A != 0
               = dyn_full                                                       otherwise

   reach_full  = dyn_full * rate
   reach_slot  = dyn_slot * 2^8 * h * (8 - pf)
   demand      = sat[0, 2^20 - 1]( leak_cal + round( min(reach_full, reach_slot) * 2^-19 ) )

``est_o.leak`` is ``leak_cal``, ``est_o.dyn_full`` is ``dyn_full``,
``est_o.dyn_slot`` is ``dyn_slot``, ``est_o.band`` is ``band``, ``est_o.rate``
is ``rate`` and ``est_o.demand`` is ``demand``.

``issue_rate``, ``cap``, ``step`` and ``rate`` are in the demand rate format,
so 2^15 is the full rate. ``issue_rate`` is the issued slots per cycle, because
s x 2^-20 is 16/(3N) and a core's peak is 3 instructions a cycle. 128 x issued
and X are the issued and available slots in the same unit (1/384 of an
instruction), so the band compares are exact. X - (X >> (k + 1)) is the
filled threshold 1 - t/2 and X - 2 (X >> k) the under threshold 1 - 2t, each
truncated toward the core. ``ratio`` has 16 fraction bits and is the full rate
over the issue rate. ``slot_ratio`` has 16 fraction bits and is the full rate
over the available slots per cycle, 128N / A, so it is 1.0 for a core that had
every slot of level 0 at P-state 0. ``factor`` and ``slot_factor`` fold the
gain into one multiply per core.

``dyn_full`` is the calibrated dynamic figure at the full rate for every core,
and ``demand`` is the draw of the conversion rule above at the non-budget level
and the firmware P-state pf. For an under core ``reach_slot`` is ``dyn_full`` times
the slots of the non-budget level, so its demand is ``leak_cal`` plus its
unscaled calibrated dynamic figure, to within the roundings, unless a
non-budget level leaves it fewer slots than it issued. A held or filled core
has its dynamic part scaled from its issue rate to its demand rate, capped by
its per-slot figure at the slots of the non-budget level.

An almost idle core would divide by a tiny issued count, so the issue rate is
held at 1.0 or above. 1.0 is one slot in 128, the slots of level 15 at P-state
7, so no level cuts such a core's power. A core that issued nothing has a rate
of 1.0, a ratio of 128.0 and a ``dyn_full`` of 128 times its calibrated dynamic
figure, and its demand is ``leak_cal`` plus the calibrated dynamic figure.
``dyn_full`` saturates at 4096 W, which at a rate of 1.0 takes a calibrated
dynamic figure above 32 W, twice the full scale of an estimate. The rate is
also held at 128.0 or below, because a ``RATE_SCALE`` rounded up can put a core
at its peak a little above it. ``slot_ratio`` is held below 256.0. It
saturates for a window with at most N/2 available slots, which at level 15 and
P-state 7 is a window in which at most one cycle in two was unstretched.

Number formats
~~~~~~~~~~~~~~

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
   * - issued x s
     - 34
     - 2^18 x 2^16
   * - 2^31 / issue_rate
     - 24-bit quotient of a 39-bit dividend
     - issue_rate >= 2^8
   * - 128 x issued, X = 3A and the two thresholds
     - 25
     - 2^18 x 2^7, 3 x 2^23
   * - cap and cap + step, in slots
     - 9, 10
     - 128 + 127 and 255 + 120
   * - M + step
     - 17
     - 2^15 + 120 x 2^8
   * - 2^23 N / A
     - 24-bit quotient of a 39-bit dividend
     - A > floor(N/2), else 2^24 - 1 without a division
   * - dynamic x factor
     - 50, as two 24 x 13 partial products
     - factor < 2^26 because g < 4 and ratio < 2^24
   * - dynamic x slot_factor
     - 50, as two 24 x 13 partial products
     - slot_factor < 2^26 because g < 4 and slot_ratio < 2^24
   * - dyn_full x rate
     - 40, as two 24 x 8 partial products
     - 2^24 x 2^15, because rate <= 2^15
   * - dyn_slot x h (8 - p)
     - 32, one 24 x 8 product, then x 2^8
     - 2^24 x 128
   * - leak_cal x 2^19 + reach + 2^18
     - 42, one sum for each reach
     - 2^39 + 2^39 + 2^18
   * - leakage lerp sums
     - 38 and 42 signed
     - 2^20 x 2^16 and 2^24 x 2^16
   * - g x leak + o x 2^11
     - 38 signed
     - 2^36 + 2^31

Accuracy against the floating-point model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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

The floating-point model of the demand evaluates the equations of the outputs
in real arithmetic too, with ``issue_rate`` unrounded and held to the same
range and ``slot_ratio`` unrounded and held below 256.0. The band, the demand
rate, the run count and the cap are exact integer rules and are the same in
both.

The demand multiplies the dynamic error by the reach over the rate the core ran
at, so its relative error is what matters.

- The ratio is off by less than 2^-16 and the factor by less than 2^-17
  against values of at least 0.5, so both add at most 2^-15 in relative terms.
  The same holds for ``slot_ratio`` and ``slot_factor``, because a window has
  at most 128N available slots and ``slot_ratio`` is then at least 1.0.
- An under core has its ratio and its rate taken from the same rounded
  ``issue_rate``, so they cancel in ``reach_full``. When a non-budget level
  makes ``reach_slot`` the lower one, the rounding of ``issue_rate`` (half an
  LSB) adds at most 2^-9 in relative terms at a rate of 1.0, and at most 2^-13
  at rates of 16.0 and above.
- The rounding of ``dyn_full`` and of ``dyn_slot`` (2^-13 W) times the reach
  over 2^15 adds at most 2^-13 W to the demand, and the final rounding 2^-9 W.
  The rounding of ``dynamic`` (2^-13 W) is multiplied by the ratio of the
  figure, at most 128 in ``dyn_full`` and at most 256 in ``dyn_slot``. In the
  demand it is multiplied back by the reach, so it stays below 2^-13 W times
  the available slots of the non-budget level over those of the window.
- The lower of two values is off by at most the larger of their errors, so the
  demand is as accurate as the reach it takes. Rounding down commutes with the
  lower of two values, so the estimator cuts both sums and then compares them,
  which is the specified result exactly.

The relative error of the demand is thus the relative error of the dynamic
estimate plus about 2^-15, plus 2^-9 W, at every level, P-state and band. The
unit testbench holds ``dyn_full``, ``dyn_slot`` and ``demand`` to 1% of the
model plus one output LSB and the rounding of ``dynamic`` times the ratio, and
checks the demand rule exactly from the reported ``leak``, ``dyn_full``,
``dyn_slot`` and ``rate``. Its worst relative errors on seed 1
(``make unit-estimator``) are 0.23% for
``dyn_full`` (a core at the lowest issue rate), 0.03% for ``dyn_slot`` and
0.19% for the demand.

Both models take ``RATE_SCALE`` as programmed. A scale rounded down by one LSB
makes every issue rate low by 1/s of itself, which is 0.07% at 4,096 cycles and
1.2% near 65,535. That does not move the demand of an under core, whose ratio
comes from the same rate, but it moves the level at which the conversion rule
starts to cut that core by that fraction. ``slot_ratio`` does not use the
scale, so the per-slot figure of a held or filled core is not affected.

Cycle figures
~~~~~~~~~~~~~

Stage E has a fixed latency of 87 cycles from the start pulse to ``done_o``,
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
     - fill bands, three registered steps
   * - 1 to 7
     - issue rates, caps and steps, then the rate rule and the run count, one
       core a cycle in each cluster, four registered steps
   * - 5 to 64
     - ratios over the issue rate and over the available slots, two dividers
       side by side, 15 cycles per core in each cluster (launch, 12 radix-4
       steps, done, factors)
   * - 2 to 70
     - MAC pipeline (select and offset, two multiply halves, rounding sum,
       saturation, weight multiply, accumulate)
   * - 23 to 85
     - shared output pipeline of 8 cycles, taking the eight clusters' figures
       of one core in eight consecutive cycles, starting every 16 cycles
   * - 86
     - staging copied to ``est_o`` at the end of the cycle
   * - 87
     - ``done_o``

Assertions in ``hrt_estimator_post`` check that the leakage and each core's
factors are ready when the output pipeline reads them. The worst margin is
3 cycles, for the factors of the first core (ready in cycle 20, read in cycle
23), so the walk order must not change without moving the divisions earlier.
The rate rule of the first core ends in cycle 4 and its division is launched
in cycle 5, which an assertion in ``hrt_estimator_scale`` checks, so the rate
walk cannot take another step without delaying the launch.

Stage C finishes 13 cycles after start, against ``WC_CALIBRATE`` = 16.

Calibration
~~~~~~~~~~~

For rail r, S is the sum of the eight raw estimates of its cores, E the rail
energy (sum of ``power_t`` samples) and n the sample count, all sampled at
start. With the present gain g and offset o:

.. code-block:: none

   P               = round( g * S * 2^-14 ) + o
   rail_estimate_o = sat[0, 2^20 - 1]( P )
   e               = E - P * n

``rail_estimate_o`` uses the gain and offset in force during the window, which
are also those of every per-core calibrated figure of that window.

Gain and offset cannot be separated at one load, so the gain is learned from
two loads. For each rail the unit keeps a level (A, P_A), which is the running
mean of the load and of the mean power per sample over the windows kept since
the load last changed, and a reference (R, P_R), which is the level that the
load left at its last change. The mean power of a window is floor(E / n), from
an ``hrt_divider`` per rail that starts in the first cycle of the stage and is
read at the commit. Under the present gain and offset, each point is off by a
gap, and the gain is moved on the difference of the two gaps:

.. code-block:: none

   x_A = P_A - ( round( g * A * 2^-14 ) + o )
   x_R = P_R - ( round( g * R * 2^-14 ) + o )
   d   = x_A - x_R

A rail whose power obeys g* x S + o* gives d = (g* - g) x (A - R). The offset
drops out, so the gain can be learned while the offset is still wrong.

Load steps
^^^^^^^^^^

The regulator current rings for about four intervals of 512 cycles after a
load step (see Rail trip), and the energy of those windows is off the linear
law by up to the size of the step. The load has changed when S differs from
the load S' of the window before and \|S - S'\| >= floor(S' / 8). The first
window after reset is not a load change. The window
in which the load changes and the ``CAL_SETTLE`` - 1 windows after it are
skipped, which means that gain and offset are held. A further change restarts
the count, and ``CAL_SETTLE`` = 0 skips nothing. A window whose load S is zero
is skipped as well, because it has no estimate to pair with its power. Such
windows come ahead of the first estimates after a reset, and a level taken
from one would become a reference at zero load, toward whose chord the gain
would walk while the load stays within an eighth.

A window is kept when it is not skipped, its sample is valid and E / n is
below 2^20. The first window kept after a change sets the level to (S, E / n),
the second moves it by half the distance to the new window, and every later
one by a quarter. When the load changes and the level holds at least one kept
window, the level becomes the reference and the level is emptied.

Update rule
^^^^^^^^^^^

We use no division in the update. With kn = ceil(log2 n) and kD = ceil(log2
\|A - R\|), a window that is not skipped takes the steps

.. code-block:: none

   gain_step   = min( cal_gain_step, floor( |d| * 2^14 / 2^kD ) )   if paired, else 0
   offset_step = min( cal_offset_step, floor( (floor(|e| / 2^kn) + 3) / 4 ) )

where the window is paired when a reference exists, the level holds at least
one kept window, A differs from R and \|A - R\| >= floor(R / 8). The level
and reference used are those before the window is added.

- The gain moves by ``gain_step`` in the sign of d x (A - R).
- The offset moves by -sign x min(2^21 - 1, round(``gain_step`` x A x
  2^-14)), so that the prediction at the level does not change.
- The offset also moves by ``offset_step`` in the sign of e.

The gain is then clamped to [``cal_gain_min``, ``cal_gain_max``] and the
offset to [-``cal_offset_max``, ``cal_offset_max``]. A rail with
``rail_dropped_i`` set or with n = 0 keeps its gain and offset, but its load
history advances.

``step_o`` is the offset move less the compensation term, o' - o - c with c
the signed term of the second bullet, saturated to plus or minus
(2^20 - 1). Because the compensation holds the prediction at the level, this
is how far the update moved the prediction at the level. A window that
leaves gain and offset unchanged gives 0. The package trims take the sum over
the rails (see Stage L).

Convergence
^^^^^^^^^^^

The shift overstates \|A - R\| by less than a factor of two, so the gain step
is between half and all of the gain error (g* - g) and has its sign. In every
paired window the gain moves toward g* by ``cal_gain_step`` or by at least half
of its error, and it never passes g*. Neither step changes d except through
the gain, because the offset step moves x_A and x_R alike. The gain therefore
converges whatever the offset does. The compensation holds the prediction at
the present level, so the offset only has to follow the error at that level,
and it removes between an eighth and a quarter of it per window, or
``cal_offset_step``. The offset step is bounded by ``cal_offset_step`` plus the
compensation, which is at most ``cal_gain_step`` x A x 2^-14.

The block must meet the following convergence rule. Take a rail whose power
obeys P = g* x S + o* with g* and o* inside the ranges, outside the skipped
windows. The load moves between two levels at least an eighth apart, stays at
each level for 16 windows, and reaches a new level within three windows.
Starting from gain g0 and offset o0, the gain and offset can travel to g* and
o* at their step limits in

.. code-block:: none

   N0 = ceil( |g* - g0| / cal_gain_step )
        + ceil( (|o* - o0| + |g* - g0| x A x 2^-14) / cal_offset_step )

windows, with A the higher load level, because the offset also travels the
compensation of the gain steps. After 2 x N0 + 32 windows the gain must be
within 4 x ``cal_gain_step``
of g* and the offset within 4 x ``cal_offset_step`` + 4 x ``cal_gain_step`` x
A x 2^-14 of o*. With ``CAL_SETTLE`` = 5 a change of level loses at most
eight windows (three changing windows, four more skipped windows and the first
kept window of the new level), so a change of level can lose eight of every 16
windows, which the factor of 2 on N0 covers, and the 32 windows cover four
further changes. The
residual allows the gain and offset to dither by a few steps around the plant
values, and a gain error to be traded against the offset at the level.

A load that changes by an eighth or more in every window leaves nothing to
learn from while ``CAL_SETTLE`` is above 0, and the gain and offset then hold.

Closed-loop results
^^^^^^^^^^^^^^^^^^^

The closed-loop test (``closed_calibration``) alternates every rail between
light and heavy work in blocks of 16 windows and checks the gain and offset
after N0 + 32 = 62 windows, with N0 taken without the compensation term, so
earlier than the rule asks, against the plant values averaged over the last 16
windows. We ran it on seeds 1 to 6 with the reset value of ``CAL_SETTLE``.

.. list-table:: ``closed_calibration``, worst rail of each seed
   :header-rows: 1

   * - seed
     - gain error (bound 0.0625)
     - offset error (bound about 1.65 W)
   * - 1
     - +0.0246 (rail 3)
     - -0.503 W (rail 1)
   * - 2
     - +0.0240 (rail 2)
     - -0.593 W (rail 3)
   * - 3
     - +0.0363 (rail 3)
     - -0.731 W (rail 3)
   * - 4
     - +0.0181 (rail 3)
     - -0.537 W (rail 3)
   * - 5
     - +0.0244 (rail 1)
     - -0.541 W (rail 1)
   * - 6
     - +0.0176 (rail 2)
     - -0.541 W (rail 2)

The plant of that test does not follow one linear law across the two loads.
The rail voltage sags by about 10 mV under heavy work, which lowers the plant
gain by about 0.03, and the leakage follows the temperature, which rises by
up to 0.8 W over a heavy block. The gain learned from two levels is therefore
a chord, and it can differ from the gain at the final load by a few hundredths
even without noise. A single window against a single reference was tried
first, and the window-to-window scatter of the regulator energy under heavy
work (about 1.5 W) moved the gain by up to 0.08. The running mean of each
level removes most of it.

Engineering notes
~~~~~~~~~~~~~~~~~

- We sample the rail and hotspot inputs at start because both move during
  the stage, and every cluster must see the same snapshot.
- We stage the per-core results and copy them to ``est_o`` in one cycle, so an
  abort (which flushes every pipeline valid bit) leaves the previous figures in
  place. A start in the cycle of an abort is ignored. The calibrated leakage is
  not staged, because the leakage unit holds it per cluster until its next
  start.
- ``hrt_divider`` restarts on a new start, so an abort in the middle of a
  division needs no flush there. A stale done pulse can only arrive in the
  launch cycle of the next division, where it is not looked at.
- The 64-to-1 count select and the 16-to-1 coefficient select feed an 19-bit
  subtract in the same cycle. The coefficient select is shared by the eight
  clusters because they walk in lockstep.
- No multiply in the estimator is fed by a select in the same cycle. The
  output pipeline registers the selected dynamic figure and both factors in
  its first stage, which follows the MAC valid, and selects the rate and the
  non-budget slots a stage ahead of the demand multiplies. The rate walk of
  each cluster registers the core's count, remembered rate, run count, cap and
  step before its products. The leakage unit selects the cluster gain a stage
  ahead of the calibration multiply. The first of these adds the one cycle
  that takes stage E from 85 to 86 cycles, and the compare of the two demand
  sums adds the cycle to 87.
- The remembered rate is not a separate register. It is ``est_o.rate`` itself,
  which only a finished stage E writes, so an abort keeps it as the
  specification requires. The run count has its own 4-bit register per core,
  written in the same cycle as ``est_o``.
- The estimator keeps its own copy of the slow level of the boundary cycle and
  of the grant latched for that boundary, with the same latch rule as the
  actuator, because both are needed after t0 when the actuator has moved on.
  The cap and the step in slots are formed at start from these and the sampled
  P-state, so the rate walk only adds and compares.
- A slot quotient that would pass 24 bits (A at most floor(N/2), A = 0
  included) is replaced by a division of 2^24 - 1 by 1 in the same lane. Both
  lanes therefore always run and finish together, and no select sits between
  the quotient and the factor multiplies.
- An under core, or a core with no available slots, gets its full-rate factor
  as its per-slot factor. The output pipeline then computes ``dyn_slot`` with
  the same rounding as ``dyn_full`` and gives exactly ``dyn_full`` for those
  cores, with no band select in front of its multiplies.
- The divider of each rail starts in the first cycle of stage C and takes its
  10 radix-4 steps, so its quotient is ready in the commit cycle and the level
  takes the mean of the window being committed. An assertion checks this
  alignment, which a longer divider or a shorter stage C would break.

Area
~~~~

The first synthesis of the full design put the estimator at 45,800 um2 of
106,064 um2. We read its cells against its function, with each module
synthesized alone (``make synth UNIT=<module>``).

- The counters, their window copies, the issue-event select and the blame
  activity of a cluster take 2,270 um2 (``hrt_estimator_counters``), 18,160
  um2 for the die. The counters and window copies are required, the blame
  activity is needed every cycle, and the issue-event select is kept, because a
  separate issue counter would count the old event in the t0 cycle of a commit.
- Each cluster's MAC carried its own full-rate stage (power rounding, the
  dynamic x factor multiply, the headroom multiply and the demand sum), which
  is busy for one cycle per core, four times a stage. One copy now serves the
  eight clusters (``hrt_estimator_post``). It takes the eight dynamic figures
  of a core in the eight cycles after they arrive, while every MAC holds its
  figure for the 16 cycles of the next core's walk. The MAC went from 1,757 to
  1,015 um2 per cluster and the shared stage adds 1,060 um2, which saves about
  4,900 um2. Stage E grows from 78 to 85 cycles, and to 86 with the
  select register below.
- The staging copy of the calibrated leakage duplicated the figure that the
  leakage unit holds per cluster, so ``est_o.leak`` is loaded from there.
- The slot ratios keep one divider per cluster (``hrt_estimator_scale``, 916
  um2), because 32 divisions of 15 cycles do not fit the stage with fewer.
- The demand rate adds one rate walk per cluster with an 18 x 16 and a
  16 x 16 multiplier, shared by the four cores, rather than one of each per
  core. ``hrt_estimator_scale`` is now 1,372.5 um2 and the cluster slice
  4,867.9 um2 (``make synth UNIT=hrt_estimator_cluster_slice``).

Verification
~~~~~~~~~~~~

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
   * - ``firmware_pstate``
     - a filled and an under core at present P-state 5 with ``PSTATE_TARGET``
       0 and 3, and at other pairs, demand exact against the rule at pf from
       the reported figures, and different from the demand at p
     - 16 cores pass (``make unit-estimator``)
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
     - ``cfg.estimator.issue_event`` changed after a t0 cycle, the ended window keeps the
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
     - 86 of 90
   * - ``calibration_converge``
     - gain errors of +18%, -16% and offsets of +2.5 W and -1.5 W, random load,
       ``CAL_SETTLE`` = 0
     - error below 0.15% after 50 windows
   * - ``calibration_dropout_bounds``
     - frozen rails on dropout and on n = 0, steps and clamps, ``CAL_SETTLE`` = 3
     - pass
   * - ``calibration_reset``
     - reset in stage C, then stage C in the first cycle after reset
     - pass
   * - ``calibration_cycles``
     - start to done
     - 13 of 16

Seeds 1 to 8 passed every case with the earlier calibration rule, with a
calibration error after 50 windows of at most 0.27%. With the present rule
only seed 1 has been run (late error 0.148%). Every check of stage E compares against the model, and every
stage C result is compared exactly with the integer model. The bench runs with
random initial register state. The timing of the pipelines at 450 MHz has been
reasoned from the stated operator delays and has not been checked by
synthesis.

Limits and thermal
------------------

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
~~~~~~~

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
~~~~~~~~

``hrt_pi_loop`` takes a signed error e and two UQ4.12 gains. The integrator I
is held with 12 fraction bits. One update runs in five cycles on one
multiplier, which is shared between the two gains.

#. S = I + ki x e, or S = I when up integration is disabled and e >= 0.
#. I' = clamp(S, 0, max x 2^12).
#. out = clamp(floor((I' + kp x e + 2^11) / 2^12), 0, max).

I' and the output are committed together at the end of the update. An abort
before that leaves both unchanged. The rounding is to nearest with ties
upward. The output and integrator reset to the loop's full-scale value. The
package loops add a feedforward to this block and are given under stage L.

======================  =========  ================  ===================  ==========
Loop                    Error      Max               Up integration       Reset
======================  =========  ================  ===================  ==========
Rail r                  see below  see below         see below            POWER_MAX
PL1                     see below  ceiling C         see below            POWER_MAX
PL2                     see below  ceiling C         see below            POWER_MAX
Hotspot h               see below  240               always               240
======================  =========  ================  ===================  ==========

Per-sample path
~~~~~~~~~~~~~~~

Every rail has its own pipeline. The regulator sample is registered at the
port. The 16 x 12 power product and the current margin are formed in the next
cycle, and the power is registered in the cycle after that.

- Rail power is floor(current x voltage / 2^9), so it has 8 fraction bits.
- The rail loop error is floor((setpoint - current) x voltage / 2^9), the
  margin to the setpoint in power terms, where the setpoint is
  RAIL_CURRENT_LIMIT[r] - RAIL_MARGIN, or 0 when the margin is larger. It is
  signed and fits 21 bits. The setpoint reads registered copies of
  RAIL_CURRENT_LIMIT and RAIL_MARGIN, new from T + 2.
- The rail energy adds the rail power of every sample, saturating at
  2^32 - 1, and the sample count saturates at 2047. Both are captured and
  restarted at ``t0``.
- ``rail_voltage_o`` is the voltage of the latest valid sample.

Package averages
^^^^^^^^^^^^^^^^

Package power P is the sum over the four rails of the latest rail power, or of
``rail_estimate_i[r]`` while rail r is dropped out. The averages are updated
once in every cycle that registers the power of at least one rail. Two rails
sampled in the same cycle therefore give one update.

With state A held at 16 fraction bits and k = PL1_SHIFT (or PL2_SHIFT):

  A' = A - floor(A / 2^k) + P x 2^(16-k)

``pl1_power_o`` and ``pl2_power_o`` are floor(A / 2^16), saturated at
``POWER_MAX``. With k = 0 the average equals the latest P. Both states reset
to zero. For a sample at the port in cycle t, the rail powers are summed in
t + 3 with the dropout flags of that cycle, and the averages are updated in
t + 4 with the PL1_SHIFT and PL2_SHIFT active in t + 3.

Rail loop
^^^^^^^^^

The rail loop runs once per valid sample, with the output going to
``rail_budget_o[r]``. It does not run while the rail is dropped out, so the
budget is held. It also skips a sample that arrives while its previous update
is still running, which can only happen when samples are closer than six
cycles. With P the rail power and e the loop error of the same sample, the
loop's max is:

- min(RAIL_BUDGET_MAX, P + RAIL_RISE) for a sample at or under the setpoint,
- min(RAIL_BUDGET_MAX, max(0, P + e)) for a sample over the setpoint.

P + e is the setpoint power at the sample's voltage, within one LSB of
floor(setpoint x voltage / 2^9). No update leaves the budget more than
RAIL_RISE above the power the rail drew, so a rail budget that is not cut by
the rail follows the rail power, and it can rise by at most RAIL_RISE over the
power of the last interval when the cores take up their grants. The first
sample over the setpoint brings the budget down to the setpoint power at once.
The loop output resets to full scale, and with a RAIL_BUDGET_MAX and RAIL_RISE
that firmware sets to full scale the integrator would otherwise come down at
RAIL_KI x e a sample, which takes more than a thousand intervals, and until
then only the trip would bound the rail.

An update starts in t + 3 for a sample at the port in cycle t. RAIL_RISE and
RAIL_BUDGET_MAX are read as the update starts, in t + 3, and RAIL_KI and
RAIL_KP in t + 5, all from registered copies new from T + 2.

Upward integration is enabled when all of these hold in t + 3, the cycle the
update starts:

- ``rail_limited_i[r]`` is set, so the rail budget cut the rail's cores in the
  last allocation,
- ``withheld_i`` is low,
- no trip raise (first stage or escalation) has occurred on the rail in the
  present interval or the four before it. Intervals are counted from ``t0``,
  and a raise in the ``t0`` cycle belongs to the new interval. A raise is
  dated by its evaluation cycle (phase 31), and every ``rail_trip_o`` pulse is
  a raise.

A trip raises slow levels that fall only through grants, and for several
intervals after it the rail runs under its setpoint with its cores held by the
trip, not by the budget. The ramp limiter gives a tripped core no grant at the
next boundary and at most CORE_RATE_LIMIT levels at each one after it, so a
core raised to 15 is back at level 0 five intervals after the trip with the
reset CORE_RATE_LIMIT of 4. Without the last condition the integrator would
rise during that release and after every trip. The loop may always integrate
downward. Neither ``binding_o`` nor the package loops take part in the rule.

Loop gains
^^^^^^^^^^

Stage X cuts a core by the slots it would issue, so a rail cut by its budget
draws close to that budget in the window after the allocation that read it.
Seen once per interval, with N samples in an interval, the integrator moves
the budget by k = N x RAIL_KI / 2^12 times the power error, and the loop has
the characteristic polynomial

  z^2 - z + k

k = 1/4 gives a double root at 1/2. At k = 1 both roots lie on the unit
circle, and the ring of the network then keeps the budget and the rail power
swinging. RAIL_KI resets to 0x0080, which gives k = 1/4 with the 8 samples of
the reset interval of 512 cycles. Firmware that lengthens the interval should
lower RAIL_KI in proportion to keep k near 1/4.

The samples carry the ring of the network, which overshoots a load step by
about a third. RAIL_KP resets to 0x0100, a sixteenth of the error of each
sample, because a larger proportional term feeds that ring back into the
budget.

Latencies
^^^^^^^^^

========================================  ==================================
Output                                    Cycle, for a sample at the port in t
========================================  ==================================
``rail_voltage_o``                        t+2
``rail_power_o``                          t+3
``pl1_power_o``, ``pl2_power_o``          t+5
``rail_budget_o``                         t+10
rail energy and sample count              counted in the window that contains t+2
========================================  ==================================

A sample whose energy is added in the ``t0`` cycle counts in the new window.
The trip outputs follow the frame timing of the rail trip below.

Shared-resource order
~~~~~~~~~~~~~~~~~~~~~

A rail and a hotspot are each shared by cores of several partitions. When one
of them is over its limit, its level goes first to the cores that draw more
than their guaranteed portions, so that a partition held at its minimum keeps
it. The rail trip and the hotspot levels use the terms below. Flags,
guaranteed portions and budgets are taken from the last completed allocation
(``core_alloc_i``), guard levels from the last stage X (``guard_level_i``), and
live figures from the rail model (see the rail trip).

================  ===============================================================
Term              Definition
================  ===============================================================
Flagged core      ``core_alloc_i[c].above`` is set, so the core's partition is
                  above lo or the core's budget was cut by its rail
Budget excess     ``core_alloc_i[c].budget - core_alloc_i[c].guaranteed``, the
                  core's budget above its guaranteed portion (never negative,
                  because the guaranteed portion is at most the budget)
Live excess       The core's live power, its live current at
                  RAIL_NOMINAL_VOLTAGE, less its guaranteed portion, or 0 when
                  that is negative (defined under the rail trip)
Live-above core   A core whose live excess is above 0, so that it draws more
                  than its guaranteed portion by the live measure
Guard level       ``guard_level_i[c]``, the level at which the core's
                  guaranteed portion fits
Keep level        The guard level less one when the core has a guaranteed
                  portion and the guard level is above 0, otherwise the guard
                  level
Escalation        A shared-resource level above a core's keep level. It is
                  allowed only when every flagged core of the rail or hotspot is
                  at its keep level and the limit is still exceeded.
================  ===============================================================

The guard level is the lowest level whose draw fits the guaranteed portion, so
at the guard level a core draws up to one level's power less than that portion.
The keep level is the highest level at which it still draws more (the same
g - 1 that limits the demand cap of the non-budget level), so a partition held
there by a rail or hotspot keeps its minimum in delivered power. A core with no
guaranteed portion has nothing to keep and may go to its guard level.

The rail trip ranks flagged cores by live excess and the hotspot levels rank
them by budget excess, in both cases largest first with ties going to the lower
core index. The live figure is used where it is available every frame, because
a core that changed its instruction mix since the allocation is misjudged by
last window's figures. A core that is not flagged is left at level 0 by these
limits until escalation.

An escalation raises the live-above cores of the rail or hotspot, up to level
15, before any other core is raised. Every escalation pulses ``rail_guard`` or
``hotspot_guard``, which logs EV_RAIL_GUARD or EV_HOTSPOT_GUARD and raises the
GUARD_BREAK interrupt, because a minimum may then be broken. A level from a
shared-resource limit never caps a core's demand below its guaranteed portion
(see the non-budget level of the actuator).

Rail trip
~~~~~~~~~

The regulator current lags the load of a rail's cores by hundreds of cycles
and rings after a step, overshooting it by about a third on a typical rail. A
sample over the limit therefore arrives too late to act on, and a change of
instruction mix at a constant issue rate raises the load with no grant. Each
rail predicts its regulator current with a discrete second-order model driven
by the live load of its eight cores, corrects the model with every sample,
and trips on the highest current the model reaches over the next half ring.
A sample over the limit trips as well, once per excursion, so that a model
that is wrong still bounds the current.

Frame
^^^^^

The model works in frames of 32 cycles. A phase counter that all rails share
is 0 in cycle 0 and counts 0 to 31. The load S of a frame is the sum of the
eight cores' ``activity_i`` values (the per-cycle event counts weighted by
BLAME_WEIGHT) over the 32 cycles from phase 31 of the frame before to phase 30
of this one. The load S(c) of core c is the same sum over its own
``activity_i[c]``, so S is the sum of the eight S(c). Both are registered in
phase 31 and used from phase 0 of the next frame.

Model step
^^^^^^^^^^

Model currents are in current codes with 8 fraction bits, held as 26-bit two's
complement values. A coefficient c in UQ0.16
scales a current x as

  m(c, x) = floor(floor(x / 2^4) x c / 2^12)

The state is the predicted regulator current I, its change per frame W and a
bias b, all reset to 0. In every frame the model steps once:

  u  = floor(S x RAIL_LOAD_GAIN / 2^5) + RAIL_LOAD_OFFSET x 2^8 + b

  W' = W + m(RAIL_MODEL_A, u - I) - m(RAIL_MODEL_B, W)

  I' = I + W' + floor(e / 2^RAIL_CORRECT_SHIFT)

  b' = b + floor(e / 2^RAIL_BIAS_SHIFT)

u is formed in phase 1, u - I in phase 2, W' in phase 4, and I' and b' in
phase 5. Each sum is saturated once, after all its terms: u =
sat(sat(S x RAIL_LOAD_GAIN / 2^5) + RAIL_LOAD_OFFSET x 2^8 + b), u - I, W',
I' with its correction, b', the innovation y x 2^8 - I, and in the look-ahead
W(k+1), I(k+1) and u - I(k+1), which is formed as sat((u - I(k)) - W(k+1)).
m() is saturated after its shift, and W0 = sat(W' x 2^RAIL_AHEAD_SHIFT).

RAIL_LOAD_GAIN is the rail current per unit of activity per cycle and
RAIL_LOAD_OFFSET the current at zero activity. For a rail that rings with a
period of T cycles and a damping ratio z, the coefficients of a step of h
cycles are A = (2 pi h / T)^2 and B = 4 pi z h / T, with h = 32 for the model
step.

RAIL_BIAS_SHIFT must be at or above RAIL_CORRECT_SHIFT. With the bias two or
more steps faster than the correction the model oscillates at the reset
coefficients, and the rail then trips and escalates every other evaluation.
The commit check accepts every pair.

The model reads RAIL_LOAD_GAIN, RAIL_LOAD_OFFSET, the four coefficients,
RAIL_CORRECT_SHIFT and RAIL_BIAS_SHIFT from registered copies, and the rail
loop reads RAIL_RISE and RAIL_BUDGET_MAX the same way. A commit reaches these
uses one cycle after it applies. A change of RAIL_LOAD_GAIN or RAIL_LOAD_OFFSET
clears b at the end of T + 1, the first cycle of the new active set, and both
over tests of the trip rule read the active RAIL_CURRENT_LIMIT, new from T + 1.

Correction
^^^^^^^^^^

A valid sample with current y at the guard input (the port register, one cycle
after the port) in cycle c sets the innovation e = y x 2^8 - I, with I as it
is in cycle c. The step in phase 5 uses the latest innovation set since the
previous step, or e = 0 if there is none. A sample in phase 5 or later
corrects the next frame's step.

The bias is cleared on a change of RAIL_LOAD_GAIN or RAIL_LOAD_OFFSET (see
Model step), because it has taken up whatever load the old settings missed and
would otherwise count that load a second time.

Look-ahead
^^^^^^^^^^

After the step the model runs eight more steps of H = 32 x 2^RAIL_AHEAD_SHIFT
cycles with u held, two cycles each in phases 7 to 22, from I0 = I' and
W0 = W' x 2^RAIL_AHEAD_SHIFT:

  W(k+1) = W(k) + m(RAIL_AHEAD_A, u - I(k)) - m(RAIL_AHEAD_B, W(k))

  I(k+1) = I(k) + W(k+1)

RAIL_AHEAD_A and RAIL_AHEAD_B are the coefficients of a step of H cycles. The
predicted peak P is the largest of I1 to I8, the forecast ahead of the present
frame, and is complete in phase 24. I0 is left out because a sample sets the
model current to its own value (with the reset RAIL_CORRECT_SHIFT of 0), and a
peak that counted it would trip on every sample of an excursion. With the
reset shift of 2 the look-ahead covers 1024 cycles, about half the ring of a
typical rail, where the first peak after a step lies.

Live load
^^^^^^^^^

The trip ranks and counts the rail's cores by their live power, the part of
the model's drive that comes from their own activity, taken at the rail's
nominal voltage. For core c of the rail, with i(c) in eighths of a current
code and p(c) and x(c) in the power format:

  i(c) = floor(S(c) x RAIL_LOAD_GAIN / 2^10) + RAIL_LOAD_OFFSET

  p(c) = floor(i(c) x RAIL_NOMINAL_VOLTAGE / 2^12)

  x(c) = p(c) - ``core_alloc_i[c].guaranteed``, or 0 when p(c) is at most
  the guaranteed portion

i(c) is the core's share of the drive u, with RAIL_LOAD_OFFSET split equally
over the eight cores and the bias left out. p(c) is its live power and x(c)
its live excess, and the core is live-above when x(c) is above 0. Because the
comparison is made in power, a commit of a new RAIL_NOMINAL_VOLTAGE moves the
ranking and the live-above bits from the next frame on.

The figures of a frame's loads are formed one core a cycle. S(c) is read in
phase c, p(c) is registered at the end of phase c + 3, and the guaranteed
portion is read in phase c + 3 and registered, so x(c) and the live-above bit
are registered at the end of phase c + 4. All eight hold the figures of one
frame from phase 12 to phase 4 of the next. For core c, RAIL_LOAD_GAIN is
read in phase c + 1, RAIL_LOAD_OFFSET in phase c + 2 and RAIL_NOMINAL_VOLTAGE
in phase c + 3, each from its registered copy, which follows a commit one
cycle later.

Order and sums
^^^^^^^^^^^^^^

In phase 12 each core is marked as a candidate when it is flagged and its
present level, the larger of ``slow_level_i[c]`` and its trip level, is below
its keep level. Candidates are ordered by x(c), largest first, with ties going
to the lower core index. For each core, A(c) is the sum of x over the
candidates ahead of it in that order, formed in phases 13 to 20. A candidate
with no candidate ahead of it is the first candidate. The candidate marks, the
order, A(c) and the live-above bits used at an evaluation are those of the
same frame. A candidate is raised to its keep level as it stands at the
evaluation, while the marks and the order stay those of phase 12.

The excess that the candidates must cover is also taken in power, at the
nominal voltage. The forecast excess E and the sample excess Ey of a sample
with current y are

  E  = floor((P - RAIL_CURRENT_LIMIT[r] x 2^8) x RAIL_NOMINAL_VOLTAGE / 2^17)

  Ey = floor((y - RAIL_CURRENT_LIMIT[r]) x RAIL_NOMINAL_VOLTAGE / 2^9)

E reads both registered copies in phase 25 and is formed from P in phases 25
and 26. For Ey, y x RAIL_NOMINAL_VOLTAGE is
taken in the cycle the sample is at the guard input and RAIL_CURRENT_LIMIT[r] x
RAIL_NOMINAL_VOLTAGE in every cycle, and the evaluation uses their difference.
All of these read the registered copies of the limit and the voltage, which
follow a commit one cycle later. E is negative when the forecast stays at or
under the limit.

The guard turns a level into power in one place. A raise of candidate c to
its keep level is counted as removing x(c) from the excess. By the rule of
stage E, an under core at a level issues the lower of its demand rate and the
level's slots, and a held or filled core is taken to use the level's slots at
its per-slot figure. Stage X takes the guard level as the lowest level whose
draw by that rule fits the guaranteed portion. A core with a guaranteed portion
therefore draws at its keep level at least that portion and less than that
portion plus one level's power. Its raise removes at most x(c), and up to one
level's power less. An under core whose demand rate already lies below the
keep level's slots removes nothing. Any shortfall shows in the forecast of the next
evaluation that sees the raised levels, which raises the next candidates. The
guard makes no other conversion between levels and power. The escalation
levels come from TRIP_LEVEL and TRIP_STEP, and the guard levels come from
stage X.

Trip rule
^^^^^^^^^

The trip is evaluated in phase 31. The rail is over when the predicted peak P
is above RAIL_CURRENT_LIMIT[r] x 2^8 or when a sample trip is pending.

A sample trip is armed after reset. A valid sample at the guard input with a
current y above RAIL_CURRENT_LIMIT[r] sets a pending sample trip with its Ey
when the sample trip is armed, and disarms it. A valid sample at or below the
limit arms it again. A sample in phase 31 counts for the next evaluation. The
sample trip therefore fires once per excursion over the limit, so it does not
trip on every other sample of a rail held at its setpoint by the rail loop,
and the later samples of an excursion do not trip by themselves. They act
through the model, which each of them corrects.

The last sample is the latest valid sample at the guard input before phase
31. It is over when its current is above RAIL_CURRENT_LIMIT[r]. After reset,
before any sample, it is not over.

=======================================  ================================================
Evaluation                               Action
=======================================  ================================================
Not over, last sample not over           every trip level of the rail returns to 0 and
                                         escalation ends
Not over, last sample over               none, the trip levels and escalation levels hold
Over, first evaluation after a raise     none, because the frame between does not show
                                         the raised levels in its load yet
Over, otherwise                          one raise, and ``rail_trip_o[r]`` pulses
=======================================  ================================================

The trip levels are held while the last sample is over because the rail lags
a cut by several samples (a cut shows about 2% of its size at the next sample
and 8% at the one after), so releasing them on the forecast alone would undo
the cut while the rail is still over its limit.

A pending sample trip is cleared by every evaluation except the first after a
raise, so it is never lost to that evaluation.

A raise with at least one candidate is a first-stage raise. It raises every
candidate c for which one of these holds to its keep level:

- c is the first candidate,
- A(c) is below E, so the candidates ahead of it do not cover the forecast
  excess,
- a sample trip is pending and A(c) is below its Ey.

Cores are raised in order until the excess is covered, all in one evaluation,
so the answer to a step does not grow with the number of cores that stepped.
A candidate whose flag has fallen by the evaluation is not raised. When every
core the rule picks has lost its flag, no level changes and the next
evaluation is not skipped, although ``rail_trip_o[r]`` still pulses.

Escalation
^^^^^^^^^^

A raise with no candidate is an escalation, which pulses ``rail_guard_o[r]``
(EV_RAIL_GUARD and GUARD_BREAK). Since a later sample of an excursion sets no
pending trip, an escalation comes from the forecast, which includes every
sample's correction and, from the second evaluation after a raise, the load
at the raised levels. An escalation goes to one of two groups, each with its
own escalation level. The first escalation of a group sets its level to
TRIP_LEVEL, and each further one adds TRIP_STEP, saturating at 15.

#. The live-above cores of the rail are raised to the next level of the first
   group, each only when its trip level is lower.
#. When the next level of the first group raises none of them (there is no
   live-above core, or each is at or above that level already), the
   escalation instead raises every core of the rail whose trip level is lower
   to the next level of the second group. The first group's level then stays.

Cores drawing above their guaranteed portions by the live measure are thus
taken up to 15 before a core at or below its guaranteed portion is raised
past its keep level. Both groups end at the evaluation that returns the trip
levels to 0.

Timing
^^^^^^

``trip_level_o``, ``rail_trip_o`` and ``rail_guard_o`` change in phase 0, the
cycle after the evaluation. The actuator takes ``trip_level_o`` as its
``trip_level_i`` in the same cycle and registers it into the throttle, so a
core raised by the evaluation in phase 31 shows its new throttle in phase 1.
Raises of one rail are therefore at least 64 cycles apart. A sample over the
limit at the guard input in cycle t, with the sample trip armed, causes a
raise by cycle t + 65. Releasing the trip level lowers no core by itself. The
actuator keeps the raised slow level, and the release goes through grants.

A load step that starts in frame F is first seen by the evaluation at the end
of frame F + 1, with the part of the step that fell in F, and in full by the
evaluation at the end of F + 2. When the flagged cores below their keep levels
can cover the forecast excess as counted above, the step is answered by one
raise, at the end of F + 1 for a step that fills frame F. The next evaluation
is skipped and the one after it, at the end of F + 3, is the first to see the
raised levels over a whole frame, so the prediction is safe three evaluations
after the frame with the step. A step that starts inside frame F may be
answered in two raises, at the end of F + 1 and F + 3, and is then safe at the
end of F + 5. When the candidates cannot cover the excess, every further
escalation adds two evaluations. The first group takes at most
1 + ceil((15 - TRIP_LEVEL) / TRIP_STEP) escalations to reach 15 (4 with the
reset values), and the second as many again, so the worst case from a step to
a safe prediction is 5 + 2 x 2 x 4 = 21 evaluations (672 cycles) with the reset
values.

Nominal die
^^^^^^^^^^^

The rail registers reset to a nominal rail of this die, so the rails are
protected before firmware writes a register. The nominal die is the one the
testbench plant models. Its rails run at 0.85 V from a regulator whose rail
rings with a period of 2,000 cycles and a damping ratio of 0.3. A core leaks
0.6 W at 0.85 V and 60 degrees C. Each event costs the power below for one
count a cycle at 0.85 V, so event e counted n times in a cycle draws n times
its figure.

=====  =========  =======  =====  =========  =======
Event  Power (W)  Weight   Event  Power (W)  Weight
=====  =========  =======  =====  =========  =======
0      1.10       11       8      0.20       2
1      0.30       3        9      0.70       7
2      0.55       6        10     1.30       13
3      0.45       5        11     0.75       8
4      0.90       9        12     0.60       6
5      0.90       9        13     0.95       10
6      0.90       9        14     0.30       3
7      0.90       9        15     0.10       1
=====  =========  =======  =====  =========  =======

Event 0 counts issued instructions. Per issued instruction, the standard mix
has 0.50 of event 1, 0.30 of event 2, 0.15 of events 3 and 8, 0.05 of events
4 to 7, 9, 12 and 14, 0.02 of event 10, 0.10 of event 11 and 0.01 of event
13, and costs 1.883 W. The vector mix has 0.70 of each of events 4 to 7 and
costs 4.223 W, and the virus has 0.55 of each of events 1 to 14 and costs
6.435 W. Event 15 counts cycles in which a core wanted to issue and could not.

Reset values
^^^^^^^^^^^^

- BLAME_WEIGHT of event e is its power in tenths of a watt, rounded half up,
  the weight column above. One unit of activity a cycle is then 0.1 W at
  0.85 V, and the weights put the standard mix at 1.911 W, the vector mix at
  4.251 W and the virus at 6.545 W an instruction, within 1.8% of the die. The
  droop blame reads the same weights.
- RAIL_LOAD_GAIN is the current of one unit of activity a cycle,
  0.1 / 0.85 = 0.11765 A or 7.529 codes, so 1928 in UQ8.8.
- RAIL_LOAD_OFFSET is the leakage of eight cores, 8 x 0.6 / 0.85 = 5.65 A,
  so 361.
- RAIL_CURRENT_LIMIT is eight cores issuing 3 vector instructions a cycle plus
  their leakage, (8 x 3 x 4.223 + 4.8) / 0.85 = 124.9 A, rounded to 125 A
  (8000), and RAIL_MARGIN is a tenth of it, 12.5 A (800).
- RAIL_BUDGET_MAX is the limit's power at the nominal voltage in the rail
  power format, floor(8000 x 0x6CD / 2^9) = 27203 (106.26 W).
- RAIL_RISE is a quarter of that, 6800 (26.56 W), so the budget of an idle
  rail can reach its ceiling in four intervals.
- RAIL_KI is 0x0080 and RAIL_KP 0x0100, the gains of the rail loop for the
  reset interval (see Loop gains under the rail loop).
- The model coefficients are those of the nominal rail, T = 2000 and z = 0.3.

A power virus on a rail with the reset values is predicted as the plant draws
it and is bounded by the limit, while the heavy and vector workloads of the
testbench plant stay below the setpoint.

Dropout
~~~~~~~

A rail drops out when no valid sample reaches the port for more than
DROPOUT_TIMEOUT cycles. If its last valid sample was at the port in cycle t,
``dropout_o[r]`` is high from cycle t + DROPOUT_TIMEOUT + 3. A commit at T
that lowers DROPOUT_TIMEOUT below the silence already passed raises
``dropout_o[r]`` in T + 2. While a rail is dropped out:

- its loop is not run and its budget is held,
- the package averages use ``rail_estimate_i[r]``, and the package trims do
  not integrate (see stage L),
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
~~~~~~~

At ``start[STAGE_LIMITS]`` the stage samples its inputs: the two averages, the
budgets, ``withheld_i``, ``dropout_o``, the limits and the sum of the four rail
budgets. Every rule below reads these samples. The ceilings are registered in
the next cycle, and the PL1 and PL2 loops start together in the cycle after
that. Each package loop feeds a target T forward
into its budget and adds a bounded PI trim S that works on the short-window
average P (``pl2_power_o``). The long-window average only picks the PL1 target.

- The PL1 target is PL1_LIMIT once ``pl1_power_o`` has reached PL1_LIMIT, and
  stays PL1_LIMIT until ``pl1_power_o`` falls below
  PL1_LIMIT - floor(PL1_LIMIT / 16). Before that, and after it lets go, the
  target is PL2_LIMIT. The hold is evaluated at every stage L start and is
  clear after reset. A PL2_LIMIT under PL1_LIMIT is the target throughout. The
  PL2 target is PL2_LIMIT.
- The error is e = T - P. The permitted rise is R = floor(T / 4), and the
  ceiling is C = min(P + R, B' + floor(T / 8), ``POWER_MAX``), where B' is the
  loop's budget from the last stage L.
- The trim is held in the PI integrator, resets to zero, and is bounded by
  plus or minus floor(T / 4). An update may not take T + S above
  max(C, its old value), so no package integrator rises above measured power
  plus one permitted rise.
- The budget is clamp(round(T + S + kp x e), 0, C).
- A package loop integrates only when its target is the one of the last stage
  L, P differs from the P of the last stage L by at most floor(T / 16),
  neither of its last two budgets was set by a new target or by the ceiling
  (a budget at or above its ceiling C counts as set by it), and no rail is
  dropped out (``dropout_o`` all low). Otherwise its integral gain is taken as
  0 for this update. After reset the records count as changed, and the P of
  the last stage L is zero.
- It may integrate upward only when its budget was a minimum at the last stage
  L (ties count for both loops) and either ``withheld_i`` is low or its budget
  is below P. Otherwise it may integrate downward only.
- Both trims take the calibration's move of the prediction (F below) in every
  stage L, whether they integrate or not, within the bounds of the trim.
- ``binding_o`` is the index of the smallest of PL1 budget, PL2 budget and rail
  sum, with ties going to the lower index.
- ``package_budget_o`` is that minimum less RESERVE, saturated at zero.

Without the hold, a load above PL1 under a higher PL2 swings between the two
limits: the average reaches PL1, the target drops to PL1, the average dips
below it and the target returns to PL2. With it, power settles at PL1 and the
package may run towards PL2 again only after the average has fallen a
sixteenth below PL1, for example after a quieter period.

In the PI block of the package loops the integrator I is the trim. With
B = T x 2^12, Tm = floor(T / 4) x 2^12, U = min(Tm, max(I, C x 2^12 - B))
and F the sum over the four rails of the calibration's ``step_o``, sampled at
the start of stage L:

#. S = I + ki x e + F x 2^12, or S = I + F x 2^12 when up integration is
   disabled and e >= 0.
#. I' = max(min(S, U), -Tm).
#. out = clamp(floor((B + I' + kp x e + 2^11) / 2^12), 0, C).

When PL2_LIMIT equals PL1_LIMIT both loops have one target and the same
error, so both budgets are equal and the tie makes PL1 the binding term.

Loop design
^^^^^^^^^^^

We treat the loop as a sampled system with one sample per interval k.

- Stage L of interval k reads P[k] early in the interval, after stages E and
  C. With PL2_SHIFT = 5 the short window is 32 package updates, about one
  interval, which averages the staggered grant application, the droop of the
  rails and the issue noise, and adds about half an interval of lag.
- The budget B[k] reaches the cores through allocation, stage X and the ramp
  limiter. Decreases apply when stage R of interval k ends and increases at
  the next boundary, so window k + 1 draws G x B[k], where G is the plant gain
  from budget to measured power. With the stage X dither G is 1 up to the
  error of the calibrated estimate.
- The regulator current follows the core current through the power delivery
  network, which rings at about 2,000 cycles with a damping ratio of 0.3. Stage
  L of interval k + 1 still sees mostly window k, so the loop has a delay d of
  two intervals, three in the worst case.

With the feedforward the trim only makes up the gain error,
e[k] = T (1 - G) - G S[k-d], and the integrator gives
S[k] = S[k-1] + ki (T (1 - G) - G S[k-d]). The characteristic polynomial is
z^d - z^(d-1) + ki G. With ki = 1/4 (0x0400) it has a double root at 1/2 for
d = 2 and G = 1, and its largest root is 0.77 for d = 3, so a trim error falls
inside 2% of the limit within a few intervals. The loop stays stable for ki G
below 0.62 at d = 3, so a plant gain up to 2.4. We set kp to 0, because on a
delay of two intervals a proportional term only feeds the ringing of the
network back into the budget.

PL1_KI and PL2_KI reset to 0x0400, PL1_KP and PL2_KP to 0 and PL2_SHIFT to 5,
which are the values of this design, so the package loops need no tuning by
firmware after reset.

The trim is a slow correction of the gain, and the large moves come from the
target and the ceiling. The error read in the two stage L after such a move
still belongs to the budget before it, and integrating it winds the trim the
wrong way: at a limit step from 110 W to 77 W it took the trim to -16 W in two
updates and the package to 51 W, and on an approach from below it wound the
trim up by a quarter of the last step. The trim therefore skips those two
updates. It also holds while a rail is dropped out, because the calibrated
estimate that stands in for the rail's measurement has a frozen calibration,
and an integrating trim would move the real power by the error of that
estimate.

A load step leaves the target and the budget where they are, but for the next
few intervals P carries the ring of the network and the lag of the estimate,
and its error says nothing about the gain. The trim therefore also skips every
update in which P has moved by more than T / 16 since the last stage L, and
holds until P has come to rest. A gain error between 0.8 and 1.25 leaves an
error of at most T / 4, so with ki = 1/4 the trim moves the budget by at most
T / 16 in one update. P follows that move over about two intervals, so most
of the learning of a gain error in that range passes the rule.

Much of the gain error that the trim learns is also removed by the
calibration, but only by ``cal_offset_step`` per rail and window (1/16 W at
reset), so a calibration that starts a few watts per rail off keeps walking
for tens of intervals. Stage X spends a budget by the calibrated estimate, so
a step that raises the prediction at the present load by F lowers the drawn
power by about F. A trim that only integrated would learn the error first and
then give it back at the calibration's step rate, behind it by about that
rate over ki (1 W with four rails at 1/16 W and ki = 1/4), which is half the
settling band at 100 W. The trims therefore take F as it comes, so the
calibration and the trim never pull against each other.

The steady trim is T (1/G - 1), and the steady budget sits that far above P.
It must fit under the trim bound T / 4 and under P + R, so R = T / 4 supports
a plant gain down to 0.8, which covers a calibration that has not yet removed
an offset of a few tenths of a watt per core. The second term of the ceiling
shapes the approach from below: after a limit step up or a load step up the
budget rises by at most T / 8 per interval, so a rise of 30% of the limit
takes at least three intervals, during which the trim does not move. A rise
spread over more than half a ring period excites the network much less than a
step. In a model of the four rails of the testbench, a staircase of T / 8 per
interval that ends at the limit overshoots by 4.8% in the short window, a
staircase of 15% of T by 8% and a single step of 30% by 11%. A plant gain above
1 adds its excess to the overshoot of the feedforward until the trim has learnt
it, which is why the trim keeps its value while a loop does not bind. A limit
step down or a load step down lowers the budget at once, and the undershoot of
the network decays with a time constant of about 1,100 cycles.

Timing
^^^^^^

``done_o`` comes in cycle s+11 for a start in cycle s, within ``WC_LIMITS`` (12).
``pl1_budget_o``, ``pl2_budget_o``, ``package_budget_o`` and ``binding_o`` change
in the cycle of ``done_o`` and are held until the next stage L. An abort before
the done leaves them unchanged. An abort in the last three cycles of the stage
comes after both loops have committed their integrators, so the next stage L
starts from the advanced integrators.

Thermal limiter
~~~~~~~~~~~~~~~

Sensor capture
^^^^^^^^^^^^^^

The thermal bus is registered at the port. A reading with an id of 40 or more
is ignored. A reading for sensor s replaces its latest reading and restarts its
age, which counts cycles from two cycles after the port and saturates at
65535. Sensor s is valid in a cycle when all of these hold:

- SENSOR_ENABLE bit s is set,
- a reading has arrived since reset,
- the reading is within [TEMP_VALID_MIN, TEMP_VALID_MAX],
- its age is below TEMP_STALE_TIME.

Critical
^^^^^^^^

``critical_o`` is high in every cycle in which at least one valid sensor's
latest reading is above CRITICAL_LIMIT. A valid reading at the port in cycle t
above the limit raises ``critical_o`` in t+2, one cycle after it is registered.
It falls when no such sensor is left, because of a cooler reading, the stale
time, a disable or a range change.

Hotspots
^^^^^^^^

Hotspot h is cluster h (cores 4h to 4h+3). Its temperature is the maximum
latest reading of the valid sensors whose SENSOR_HOTSPOT is h. A scan walks one
sensor per cycle, so every hotspot maximum is rebuilt every 40 cycles. At
``t0`` the last complete scan is latched into ``hotspot_temp_o`` and
``hotspot_invalid_o``. A hotspot with no valid sensor is flagged invalid and
keeps its last temperature for leakage. The latched values lag the sensors by
up to 2 x 40 + 2 cycles.

Hotspot loops
^^^^^^^^^^^^^

At ``start[STAGE_ESTIMATE]`` the loop of every valid hotspot runs once on the
error THERMAL_LIMIT - ``hotspot_temp_o[h]``. The output u is headroom in
sixteenths of a level. The hotspot's steps are N = floor((240 - u + 2) / 4),
from 0 to 60, where one step is one level on one core, so a full shortfall
gives 15 levels on all four cores. An invalid hotspot's loop is not run.

The steps are placed by the shared-resource order, with flags, budget
excesses, keep levels and live-above bits sampled at the start. The live
measure of a core is the live-above bit of its rail guard (``live_above_i[c]``,
set when the core's live current from its own activity in the last frame is
above its guaranteed portion, see the rail trip).

#. The flagged cores of the hotspot, in order of budget excess, each take steps
   up to their keep level until N runs out. Cores that are not flagged take
   none.
#. Steps left after every flagged core is at its keep level escalate only when
   the hotspot is above THERMAL_LIMIT (``hotspot_temp_o[h]`` greater than the
   limit). All four cores then take them up to level 15 in this order: the
   live-above cores first, then the others, and within each group the flagged
   cores by budget excess and then the rest by core index.

``hotspot_guard_o[h]`` pulses with ``done_o`` when steps escalate.
``hotspot_over_o[h]`` is set when the hotspot is valid and its temperature is
above THERMAL_LIMIT + THERMAL_MARGIN. It is status only and does not change the
levels.

=======================================  ==========================================
Hotspot h                                ``thermal_level_o[c]`` for its cores
=======================================  ==========================================
Invalid                                  HOTSPOT_SAFE_LEVEL
Valid                                    steps placed as above, 0 to 15
=======================================  ==========================================

``thermal_level_o``, ``hotspot_over_o``, ``hotspot_guard_o`` and ``done_o``
change in cycle s+9 for a start in cycle s, well within ``WC_ESTIMATE`` (90).
An abort before the done leaves them unchanged.

Timing
~~~~~~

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
~~~~~~~~~~~~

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
``hotspot_maximum_and_levels``     hotspot maximum, loop steps, order, guard and escalation rules
``hotspot_order_and_escalation``   fill order by excess, guards, escalation and its event, stop below the limit,
                                   live-above cores first in the escalation
=================================  ===========================================================

Allocator
---------

The allocator (``hrt_allocator``) runs stage A of the interval sequence. It
turns the package budget, the four rail budgets and the per-core demands into a
share per partition and a budget and guaranteed portion per core. All the
arithmetic is unsigned fixed point in the power format (1/256 W per LSB), and
every quotient and product rounds down, so no result can exceed the budget it
was cut from.

The datapath has four parts:

- a demand accumulator with one lane per rail
- a lambda search (``hrt_allocator_search``) with eight weight multipliers, a
  clamp stage, an adder tree and a budget compare, each stage registered and
  the weights registered ahead of the multipliers
- four ``hrt_divider`` lanes for the reciprocals and ratios
- a bank of eight registered 20 x 20 multipliers with a lane adder tree
  (``hrt_allocator_bank``) for the split, the rail sums and the rail cut

Ports
~~~~~

=====================  ===  ==========================================================
Port                   Dir  Use
=====================  ===  ==========================================================
``cfg_i``              in   the ``partition`` member: ``core_part``, ``part_enable``,
                            ``part_weight``, ``part_min``, ``part_cap``
``seq_i``              in   ``start[STAGE_ALLOCATE]`` and ``abort``
``est_i``              in   ``demand`` of every core
``package_budget_i``   in   package budget, already less the reserve
``rail_budget_i``      in   power budget of each rail
``core_alloc_o``       out  ``budget``, ``guaranteed`` and ``above`` per core
``share_o``            out  share of each partition
``rail_limited_o``     out  rail r cut its cores in the last allocation
``min_scaled_o``       out  one-cycle pulse with ``done_o`` when minimums were scaled
``min_scaled_flag_o``  out  held from a scaled allocation to the next unscaled one
``done_o``             out  one-cycle pulse, outputs valid and stable
=====================  ===  ==========================================================

Both budgets are captured at start, because the rail budgets move with every
regulator sample. The demands and the partition fields are read while the stage
runs, which the sequencing contract allows because the estimator and the active
configuration only change at or after the next boundary, and the boundary aborts
a running sequence. Outputs change only in the cycle before ``done_o`` and then
hold until the next allocation completes.

Allocation rule
~~~~~~~~~~~~~~~

Partition demand ``D(p)`` is the sum of the demands of the cores mapped to an
enabled partition. A disabled partition has ``D(p) = 0``, so its share, its
cores' budgets and their guaranteed portions are all 0. With ``B`` the captured
package budget:

- ``hi(p) = min(cap(p), D(p))``
- ``lo(p) = min(min(p), cap(p), D(p))``, which keeps lo at or below hi even for
  a minimum above the cap (the commit check rejects that case)

The share follows one of three cases.

===========================  ==================================================
Case                         Share ``s(p)``
===========================  ==================================================
``sum(hi) <= B``             ``hi(p)``
``sum(lo) <= B < sum(hi)``   ``clamp(floor(w(p) x lambda), lo(p), hi(p))``
``sum(lo) > B``              ``floor(lo(p) x k / 2^20)`` with
                             ``k = floor(B x 2^20 / sum(lo))``
===========================  ==================================================

In the middle case ``lambda`` has 20 integer and 8 fraction bits, and it is the
largest such value for which the sum of the shares is at most ``B``. A weight of
0 holds its partition at lo in this case. When every partition with a nonzero
weight reaches hi and the sum still fits, lambda runs to its all-ones value and
the shares stop there.

Accuracy of the share
^^^^^^^^^^^^^^^^^^^^^

We compare with the exact weighted max-min share ``s*(p)``, which is the same
clamp with a real-valued lambda that makes the shares sum to exactly ``B``.
Each share differs from ``s*(p)`` by less than 8 LSB (1/32 W). Rounding the
product down costs under 1 LSB per partition, and an 8-bit lambda fraction costs
under ``w(p)/256`` LSB. When the chosen lambda lies above the exact one, the
excess of one partition is bounded by the rounding loss of the other seven.
The 1% allocation target therefore holds for any package budget of 3.2 W
(800 LSB) or more. The scaled case is within 2 LSB of ``lo(p) x B / sum(lo)``.

Minimum scaling
^^^^^^^^^^^^^^^

When the minimums do not fit, every partition gets its lo scaled by the same
ratio ``k``, and that scaled value is also the partition's guaranteed amount
for the split. ``min_scaled_o`` pulses with ``done_o``, and
``min_scaled_flag_o`` is set at the same time and cleared by the next allocation
that does not scale. Note that the flag is level status, while the interrupt
and the log entry come from the pulse.

Split across cores
~~~~~~~~~~~~~~~~~~

Each share is split in proportion to demand through one reciprocal per
partition. The demand is normalized first, ``N(p) = D(p) << z(p)`` with ``z(p)``
its leading zeros in 25 bits, so every reciprocal carries 18 fraction bits
whatever the demand:

- ``r(p) = floor((2^43 - 1) / N(p))``, in ``[2^18, 2^19)``
- ``f(p) = floor(s(p) x r(p) / 2^(25 - z(p)))``, the share over demand with 18
  fraction bits
- ``budget(c) = floor(demand(c) x f(p) / 2^18)``

The guaranteed portion uses the same steps with ``lo(p)`` in place of ``s(p)``,
or the scaled lo when the minimums are scaled. A core of zero demand gets 0 for
both. Because the numerator of ``f`` is at least that of the guaranteed factor,
a core's guaranteed portion never exceeds its budget, and the cores of a
partition never sum past its share. Each core is at most
``1 + demand(c) x 2^-17`` LSB below its exact part, so a partition held at its
minimum receives its minimum less at most about 1 LSB per core.

Rail cut
~~~~~~~~

For rail r (cores 8r to 8r+7), ``S(r)`` is the sum of its core budgets,
``G(r)`` the sum of their guaranteed portions and ``R(r)`` the captured rail
budget. When ``S(r) <= R(r)`` the rail is left alone. Otherwise one ratio is
divided per rail and applied to every core of the rail.

=====================  ==========================================  ========================================
Case                   Ratio ``k(r)``                              New budget and guaranteed
=====================  ==========================================  ========================================
``G(r) <= R(r)``       ``floor((R - G) x 2^20 / (S - G))``         ``g + floor((b - g) x k / 2^20)``,
                                                                   guaranteed unchanged
``G(r) > R(r)``        ``floor(R x 2^20 / G)``                     ``floor(g x k / 2^20)`` for both
=====================  ==========================================  ========================================

In the first case the excess comes out of the parts above the guaranteed
portions, in proportion to them, so a partition sitting at its minimum keeps
it. In the second case the rail cannot carry the guarantees, and we cut the
guaranteed portions in proportion and report the cut value as the new
guaranteed portion, which the actuator's guard level then follows. Both cases
leave the rail sum at or below ``R(r)``. ``rail_limited_o[r]`` is set whenever
``S(r) > R(r)``.

Flags
~~~~~

``core_alloc_o[c].above`` is set when the core's partition has ``s(p) > lo(p)``
or the rail cut lowered the core's budget. A ratio below one lowers every
nonzero part, so a core counts as cut when its rail was limited and it had an
above-guaranteed part (first case) or any budget at all (second case). In the
scaled case no partition is above lo.

Invariants
~~~~~~~~~~

The following hold at every ``done_o`` and are asserted in the RTL:

- the core budgets sum to at most ``package_budget_i`` as captured at start
- the shares sum to at most the same budget
- the cores of each rail sum to at most the captured ``rail_budget_i[r]``
- the cores of each partition sum to at most ``share_o[p]``
- every core's guaranteed portion is at most its budget

Cycles
~~~~~~

For a given case, every input takes the same number of cycles, so the search
case is the worst case. Figures are counted from the start cycle to the
``done_o`` cycle and match the unit testbench.

===========================  ======
Case                         Cycles
===========================  ======
``sum(lo) <= B < sum(hi)``   172
``sum(lo) > B``              102
``sum(hi) <= B``             86
===========================  ======

In the search case the cycles are spent as follows.

==========================================  ======
Step                                        Cycles
==========================================  ======
demand lanes, lane sums, lo and hi          11
lambda search (2 bound trials, 14 steps
of 8 cycles, final pass)                    124
share factors, core budgets, rail sums      15
rail division and cut                       21
commit                                      1
==========================================  ======

The reciprocals, the guaranteed portions and their rail sums are computed while
the search runs. The worst case stays below ``WC_ALLOCATE`` (200), and an
assertion checks that ``done_o`` comes within ``WC_ALLOCATE`` cycles of start.

Abort and reset
~~~~~~~~~~~~~~~

``seq_i.abort`` returns the allocator and its search to idle in the next cycle.
No ``done_o`` follows and the outputs keep the last completed allocation.
Divider lanes that are still busy finish on their own and are restarted by the
next allocation. Reset clears every output to 0, which the actuator reads as no
budget.

Timing notes
~~~~~~~~~~~~

- Every multiply sits alone between registers. The weight multiply is 8 x 28
  bits and the shared bank 20 x 20 bits.
- The budget compare of the search adds the last two tree sums and the inverted
  budget through one carry-save row, so it costs one carry chain.
- Bounds (three compares and a mux), the leading-zero count with its shift, and
  each divider digit (three parallel subtracts) each take one cycle.
- There is no divide operator. The divider lanes are radix-4 and run 10 digit
  cycles per 20-bit quotient.

Sequential divider
~~~~~~~~~~~~~~~~~~

``hrt_divider`` is a shared leaf. It divides an unsigned ``DividendWidth``-bit
dividend by an unsigned ``DivisorWidth``-bit divisor and produces a
``QuotientWidth``-bit quotient (even) and the remainder, two quotient bits per
cycle from three parallel subtractions against 1, 2 and 3 times the divisor.

=================  ===  =====================================================
Port               Dir  Use
=================  ===  =====================================================
``start_i``        in   one-cycle pulse, operands sampled in that cycle
``dividend_i``     in   dividend
``divisor_i``      in   divisor
``busy_o``         out  high from the cycle after start until the last digit
``done_o``         out  one-cycle pulse, quotient and remainder valid
``quotient_o``     out  held until the next start
``remainder_o``    out  held until the next start
=================  ===  =====================================================

``done_o`` comes ``QuotientWidth/2 + 1`` cycles after ``start_i``. The caller
must keep the quotient within ``QuotientWidth`` bits, that is the dividend
shifted right by ``QuotientWidth`` must be below the divisor, and this is
asserted. A zero divisor gives an all-ones quotient. A start while busy drops the
running division and begins the new one.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/allocator``) drives the allocator directly and
compares every result with a reference model in real arithmetic. The model finds
the exact weighted max-min level by walking the sorted breakpoints ``lo/w`` and
``hi/w`` of the piecewise-linear share sum, then applies the scaled-minimum
rule, the proportional split and the rail cut without rounding.

A result passes when each share and each core budget and guaranteed portion is
within 1% of the package budget of the reference, each share is also within the
8 LSB bound stated above, and the invariants hold. The rail flag is checked
wherever the reference rail sum is more than 1% of the budget away from the rail
budget. Random cases draw package budgets from 4 W to 400 W, so the 1%
tolerance is never tighter than the 8 LSB bound.

======================  =============================================================
Case                    What it covers
======================  =============================================================
floor_idle              budget 100 W, two saturated equal-weight partitions, a
                        40 W minimum on one: 50/50
floor_binds             the same with a 60 W minimum: 60/40
caps                    two partitions capped below their fair share
idle_donate             idle partitions with minimums donate to busy ones
disabled                disabled partitions get 0 on every core
min_equals_cap          a partition whose minimum equals its cap
min_scaled              minimums above the budget, pulse and held flag, then cleared
rail_virus              virus partition and a neighbour at its minimum on one rail,
                        the neighbour keeps its minimum
rail_deep               rail budget below the guaranteed sum
zero_budget             zero budget with and without minimums
weights                 weights of 0, 1, 3 and 255
saturated               every partition at hi
worst_case              search case with every rail cut, cycle count against 200
abort                   abort at six points, no done, outputs held, clean rerun
reset                   reset in mid-allocation, reset values, clean rerun
random                  250 random allocations on a fixed seed
======================  =============================================================

Ramp limiter
------------

The ramp limiter keeps the rise of the total issue rate within ``RAMP_STEP``
per interval. It lowers caps in stage R, computes the grants for the next
window, clamps every cap to its recent usage just before the boundary and hands
the trimmed grants to the actuator. It also keeps the droop blame and the
partition penalties. The unit is ``hrt_ramp_limiter``, which holds the stage R
sequence and contains four blocks: ``hrt_ramp_reclaim`` (usage, cap decreases
and the slack budget of stage R), ``hrt_ramp_grant`` (room, the two passes and
the trim), ``hrt_ramp_clamp`` (the boundary clamp, the trip hold and the
delivery) and ``hrt_ramp_blame`` (the droop blame and the penalties).

Caps are counted in sixteenths of a core's peak issue rate. A core at slow level
L has a cap of 16 - L, so caps run from 1 to 16. A core at P-state p can issue
only (16 - L)(8 - p) slots a cycle, in eighths of a sixteenth, and every
comparison of a cap with a usage is made on these slots at the core's slot
P-state (``pstate_i``, the actuator's ``slot_pstate_o``). Room and the trim
count in levels, and the grants are delivered in slots.

Usage
~~~~~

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
- The charge of a core is 2 x max(0, (16 - L)(8 - p) - 8 x usage) + excess,
  in 1/16 of a sixteenth, with L its new level and p its P-state. At P-state
  0 this is 16 x max(0, cap - usage) + excess.
- The budget is ``RAMP_STEP`` less the charge sum rounded up to whole
  sixteenths, saturated at 0.

``RATE_SCALE`` should be rounded down by firmware. A scale rounded up makes the
usage of a core at its cap read one sixteenth high, and the invariant then holds
only to within one sixteenth per core.

Stage R
~~~~~~~

Stage R starts on ``seq_i.start[STAGE_RAMP]`` and runs in this order:

1. Usage of all 32 cores, 8 cores a cycle on one multiplier per cluster.
2. New caps, all cores in one cycle. Every cap above its target cap
   (16 - ``target_level_i``) drops to the target cap. An under core
   (``est_i.band``) then drops, if that is lower, to its reclaim level, the
   level with the fewest slots that still leave its usage plus the headroom
   below the filled band. With S(L) = (16 - L)(8 - p), k = ``CAP_TOL_SHIFT``
   and v = 8 x min(16, usage + ``RAMP_HEADROOM``), the reclaim level is the
   largest L in 0..15 with v < S(L) - (S(L) >> (k + 1)), and 0 when there is
   none. Held and filled cores are not reclaimed. A cap is never raised. The
   new levels go out with one ``raise_valid_o`` pulse, and ``raise_level_o``
   is 16 - new cap for every core, never below the slow level that was read.

   S(L) - (S(L) >> (k + 1)) is the filled threshold of the estimator for a
   window spent at level L, so a core that issues its usage plus headroom at
   its reclaim level does not read filled, and at the next level it would. The
   threshold falls as L rises, so the levels that pass run from 0 to the
   reclaim level. k is the active ``CAP_TOL_SHIFT``, registered one cycle
   ahead of the new caps.

   Note that an under window needs a fill below 1 - 2t. With k = 0 no window
   is under, and with k = 1 only an idle core with an odd count of available
   slots is, so stage R reclaims almost nothing at these settings and only the
   clamp lowers caps.

3. Room per core: min(``CORE_RATE_LIMIT``, target cap - new cap) for a
   filled core below its target cap, 0 for every other core, so under and held
   cores get no grant. A filled core is not reclaimed, so its new level is the
   higher of its slow and target levels.
4. Pass 1, in parallel for every partition. The allowance is
   ``PART_ALLOWANCE[p]``, or ``PART_ALLOWANCE[p] >> PENALTY_SHIFT`` while the
   partition is penalized. The partition walks the 32 core positions once,
   starting at its pointer and wrapping, and gives each of its own cores
   min(room, allowance left). Partitions use the active map ``CORE_PART``.
5. Pool. The allowance left over in every enabled partition, penalized ones
   included, is summed. Disabled partitions add nothing.
6. Pass 2, pair by pair from the rotation pointer P: cores 2P and 2P + 1
   first, then 2P + 2 and 2P + 3, and so on with wrap. A core of an enabled,
   unpenalized partition gets min(room left, pool left) on top of its pass 1
   grant.
7. Trim, in the same order. Each core keeps min(grant, budget left).

The pointer of a partition moves to the position after the last of its cores
that received a pass 1 grant, and stays put when none did. The rotation
pointer is updated at the end of every stage R:

- It moves to the pair of the first core the trim cut, when that pair is
  not P.
- It moves one pair on otherwise, that is when the trim cut nothing or the
  first core cut is in pair P.

It resets to pair 0. All pointers are kept across intervals and updated only
when stage R finishes, so the rotation pointer moves at every stage R that
finishes. A core cut by the trim comes first in the next stage R, except in
pair P, which moves on so that a budget below one request, or no budget at
all, still serves every pair in turn. Cuts at the boundary clamp do not move
the rotation pointer.

``withheld_o`` is set at the end of stage R when the trim cut any grant, and
cleared when it did not. An allowance or a rate limit never sets it. It is also
set when the boundary trim cuts a grant, and holds until the next stage R ends.

Timing of stage R
~~~~~~~~~~~~~~~~~

=====================  =====================================================
Event                  Cycle after the start pulse
=====================  =====================================================
``raise_valid_o``      8
``done_o``             59
=====================  =====================================================

Both move out by up to 4 cycles when the boundary clamp multiplies, because
stage R waits for it.
The unit asserts that ``done_o`` comes within ``WC_RAMP`` (72) cycles.

An ``abort`` returns stage R to idle with no ``done_o``. Cap decreases already
sent stand. Grants, pointers and ``withheld_o`` keep their old values.

Boundary clamp
~~~~~~~~~~~~~~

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

The clamp lowers every cap, where that is lower, to the cap of the band reclaim
level of the core, the level that stage R gives an under core, taken here for
every core whatever its band. With S(L) = (16 - L)(8 - p), k =
``CAP_TOL_SHIFT`` and v = 8 x min(16, usage + ``RAMP_HEADROOM``), the band
reclaim level is the largest L in 0..15 with v < S(L) - (S(L) >> (k + 1)), and
0 when there is none. The slow level and the P-state p are read at the clamp
cycle of the core, and k is the active ``CAP_TOL_SHIFT``. A core that goes on
issuing at its rate so far therefore reads held or under in the next window,
so it is neither granted nor clamped back at the boundary after it. A core
whose usage plus headroom is at or above the filled threshold of its present
level keeps its cap, because no higher level passes the rule. An idle core is
still brought down, to level 15 at a headroom of 0. The budget after the clamp
is computed as in stage R from the clamped caps. The pending grants are then
trimmed in the order of stage R: core c keeps min(grant, max(0, budget - sum
of the stage R grants of the cores before c)).

For example, a core that issues 5.4 sixteenths reaches a usage of 6 at
``pre_t0``. At headroom 0, k = 3 and P-state 0 it is clamped to level 9, a cap
of 7 and 56 slots, where a window at that rate has a fill of 0.77. A cap of 6
would put the threshold at 45 slots, below the 48 of its usage.

``grant_o[c]`` carries the kept grant g in slots, g x (8 - s) with s the
core's ``pstate_i`` in cycle t0 - 2. Every granted level is charged as a whole
sixteenth, which is 8 slots, so a grant never carries more slots than the
budget charged for it.

A core whose ``trip_level_i`` was above 0 in any cycle from the last boundary
to t0 - 3 gets a zero grant instead, and the cores after it keep theirs. The
regulator current goes on rising for up to a quarter of the rail's ring period
after the load that tripped the rail, and a release at the next boundary would
add to that rise while the guard trips one core per evaluation. This hold does
not set ``withheld_o``.

``grant_valid_o`` is asserted exactly once per boundary, in cycle t0 - 1. Its
grants are all zero when stage R did not finish before ``pre_t0``, or when the
sequence was aborted. ``grant_o`` holds its value until the next
``grant_valid_o``.

With these rules the slots of the next window sum to at most the usage of the
ending window plus ``RAMP_STEP``, so the total issue of a window is at most the
previous window's plus the step in issued counts. A P-state step down only
removes slots, and a step up keeps them (see the actuator), so this holds
across P-state changes.

The commit check keeps ``RAMP_STEP`` at or above 32 x (``RAMP_HEADROOM`` + 1 +
B) (code 8) so that the charges of 32 reclaimed or clamped cores never take
the whole step. The charge of one such core is at most 16 x (H + 1 + B) in
1/16 of a sixteenth, with H the headroom:

- A core at its band reclaim level L below 15, whether reclaimed by stage R or
  clamped at the boundary, fails the rule at L + 1, so
  S(L + 1) - (S(L + 1) >> (k + 1)) <= v <= 8 x (usage + H). The usage of a
  clamped core is its usage so far, and S is taken at the P-state read at its
  clamp. One level holds 8 - p slots, so its charge is at most
  16H + 2 x (8 - p) + 2 x (S(L + 1) >> (k + 1)) plus its excess. The excess is
  at most 16, and it is 0 when the usage is 0. At level 15 the charge is at
  most 16, because S(15) <= 8 and the excess is 0 for a usage of 0. A higher
  slow or target level only lowers S(L).

The reclaim part of the bound is therefore one level and the band share of the
slots one level up, which is at most 120 >> (k + 1) slots (7.5 sixteenths at
k = 0). Taking every usage, headroom and P-state with the largest excess of 16
gives the largest charge above 16 x (H + 1):

=====  ==============================  ===
k      Largest charge above 16(H + 1)  B
=====  ==============================  ===
0      128                             8
1      64                              4
2      36                              3
3      22                              2
4      18                              2
5..7   16                              1
=====  ==============================  ===

B is the charge above 16 x (H + 1) rounded up to whole sixteenths. At k = 3,
H = 0 and P-state 1, a core whose count puts its usage just above 9
sixteenths (usage 10, excess 16) has v = 80, and S(3) = 91 passes (threshold
86) while S(4) = 84 does not (threshold 79). Its charge is
2 x (91 - 80) + 16 = 38, above 16 x 2, so a share of 16 x t/2 sixteenths alone
does not cover the level step.

Release after an emergency
~~~~~~~~~~~~~~~~~~~~~~~~~~

Take N cores that are all D levels above their target levels, as after an
emergency, with the targets and P-states holding still, every core of the die
filled at full demand at whatever P-state it runs, and partition
allowances that cover every request. With S the ``RAMP_STEP`` and r the
``CORE_RATE_LIMIT``, every core is back at its target level once the grants of
boundary

   W + 2 + floor((2 x N x D - 1) / (S - 32)) + ceil(D / r)

have been applied, where W is the boundary that opens the window in which the
emergency ends. With the reset values (S = 128, r = 4), N = 32 and D = 15 this
is W + 2 + 9 + 4 = W + 15. The bound follows from these points:

- The first grants are applied at W + 3 at the latest. They come from the
  stage R of window W, or of window W + 1 when the emergency ends after stage
  R has read the slow levels. A core that was below its cap before the
  emergency can take one more window to read as filled, and it gets no grant
  while it reads held.
- A filled core at full demand uses every slot, so it is charged its
  rounding excess, under one sixteenth, plus at most the grant it received at
  the boundary that opened the window, because stage R compares the raised
  level with the usage of the window before. A level granted at P-state p adds
  (8 - p)/8 of a sixteenth and is counted as a whole one. The stage R budget
  after a boundary that granted G in total is therefore at least S - 32 - G,
  and the clamp budget at least S - 32.
- In a grant interval where either trim cuts, the grants sum to the budget of
  that trim, so this interval and the one before it grant at least
  B = S - 32 together. The grants of an interval count in at most two such
  pairs, and those of the last interval in one, so there are at most
  floor((2 x N x D - 1) / B) of these intervals.
- In every other grant interval each core gets min(r, what it still needs),
  so there are at most ceil(D / r) of them.

At full demand the grants therefore tend to alternate between about S - 32
and nearly 0, and the release runs at about half the step. The rotation does
not change the bound. It moves the cut to other cores from one interval to the
next, so the same cores do not wait every time.

The bound holds at any P-state because stage R and the clamp compare usage
with the slots at the slot P-state, so a slowed core at full demand is
neither reclaimed nor clamped. While a step up is pending, the core still
runs at the slower P-state with fewer slots than its slot P-state counts, so
the clamp can take a level from it. A P-state step moves the target, because stage
X converts budgets at the new clock, and a step up also raises the level
(rule 1 of the actuator). D is then counted from the levels and targets after
the last step. With the reset policy a core held at level 12 or above for 4
whole windows is stepped down, which a slow release can cause.

Droop blame
~~~~~~~~~~~

Activity is summed per core over aligned 64-cycle spans counted from reset
release. It is the ``activity_i`` of the rail trip, the per-cycle event counts
weighted by BLAME_WEIGHT, so a change of instruction mix at a constant issue
count moves it. For each core the rise is the sum of the last complete span less
the sum of the span before it. A rail leader is kept per rail, which is the core
of the rail (cores 8r to 8r + 7) with the largest rise, the lowest index winning
a tie. The rises and leaders are registered, so a droop sees spans that ended up
to 66 cycles earlier.

Note that a step of activity is seen in full only when it lands on a span
start. For a step in span n, droops from 3 to 66 cycles after the end of span n
see the part of span n after the step, and droops in the 64 cycles after those
see the part before it. A droop within the span of the step sees none of it and
can be charged to another core of the rail.

On ``droop_i[c].droop_event`` the droop is charged to the partition of the
rail leader when the leader's rise is above 0, and to the partition of core c
otherwise. Partitions come from the active ``CORE_PART``. ``blamed_part_o[c]``
takes the charged partition one cycle after the droop and holds it until the
next droop of core c. It is 0 from reset until the first droop of core c, so
the monitor counts the stretched cycles before that droop for partition 0.

Charges are counted per partition and handed on as counts, every partition in
the same cycle (``charge_count_o[p]``), so droops at any rate the ports allow
are all charged and none waits behind another. A droop event in cycle k is
counted in cycle k + 3. The count of a cycle goes to the partition's history
of the present interval and to counter 104 + p in that cycle.

``charge_count_o`` is 0 in the two cycles after a t0 cycle T. The charges that
would have come out in cycles T + 1 and T + 2 are held and added to the count
of cycle T + 3, because the window counts of the older intervals and
``BLAME_INTERVALS`` are registered ahead of the charge and in those two cycles
do not yet include the shift of the boundary or a new window length. One core
gives at most one droop event a cycle, so a count is at most 96.

Penalties
~~~~~~~~~

Each partition keeps its charges per interval for the last 16 intervals. The
window is the present interval and the ``BLAME_INTERVALS`` - 1 before it (the
present one alone when ``BLAME_INTERVALS`` is 0 or 1). When the count of a
cycle brings the window count to at least ``BLAME_COUNT``:

- the partition is penalized for ``PENALTY_INTERVALS`` boundaries, counting the
  interval in which the cut starts as the first,
- ``penalty_o[p]`` pulses for one cycle, unless the partition was already
  penalized, in which case the cut is restarted without a pulse,
- the partition's charge history is cleared, so a further cut needs
  ``BLAME_COUNT`` new charges.

A t0 cycle T belongs to the interval it starts, so a count in T is judged
against the window of that new interval. The window holds the count of T and
the ``BLAME_INTERVALS`` - 1 intervals before it, the interval that ends at T
being the first of them, and the oldest interval of the window that ends at T
is left out. ``BLAME_INTERVALS`` is the value active in T, because a commit
applied at T changes it only from T + 1. A cut whose last interval ends at T
is over in T, so a count in T that reaches ``BLAME_COUNT`` starts a new cut
with a pulse.

The whole count of the cycle that reaches ``BLAME_COUNT`` is dropped with the
history, including charges beyond those needed to reach it, so the new history
starts with the charges of the next cycle. ``PENALTY_INTERVALS`` of 0 disables
cuts. ``penalized_o[p]`` is high from the cycle after the cut starts to the
t0 cycle of the boundary that ends it. Every partition is checked in the same
cycle, so several partitions can be cut together, each as if it were alone.

Ports
~~~~~

=====================  =========  ==============================================
Port                   Direction  Use
=====================  =========  ==============================================
``cfg_i``              in         The ``ramp`` member: ramp, allowance and blame
                                  fields, rate scale
``core_part_i``        in         Partition of each core
``part_enable_i``      in         Partition enables
``cap_tol_shift_i``    in         ``cfg.estimator.cap_tol_shift``, the fill band
                                  tolerance k of the stage R reclaim
``win_rate_scale_i``   in         ``RATE_SCALE`` of the window set, for stage R
``seq_i``              in         ``start[STAGE_RAMP]``, ``pre_t0``, ``t0``,
                                  ``abort``
``est_i``              in         ``issued`` and ``band``
``issue_live_i``       in         Running issue count, sampled at ``pre_t0``
``activity_i``         in         Blame activity per core and cycle
``droop_i``            in         ``droop_event``
``slow_level_i``       in         Present slow levels
``target_level_i``     in         Target levels of stage X
``pstate_i``           in         Slot P-state of each core
``trip_level_i``       in         Rail trip levels, for the trip hold
``raise_valid_o``      out        One-cycle pulse with ``raise_level_o``
``raise_level_o``      out        Level to raise each slow level to
``grant_valid_o``      out        One pulse per boundary, in cycle t0 - 1
``grant_o``            out        Grants in slots, applied from the next t0
``withheld_o``         out        The step cut a grant
``charge_count_o``     out        Droop charges of each partition in the cycle
``blamed_part_o``      out        Partition charged for each core's last droop
``penalized_o``        out        Allowance cut in force
``penalty_o``          out        One-cycle pulse when a cut starts
``done_o``             out        End of stage R
=====================  =========  ==============================================

Assertions
~~~~~~~~~~

- ``done_o`` within ``WC_RAMP`` cycles of the start.
- The grants of stage R sum to at most the budget the trim started from, and
  each is at most ``CORE_RATE_LIMIT``.
- The delivered grants sum to at most the budget after the clamp.
- The clamp raise comes exactly 3 cycles before t0, and ``grant_valid_o`` in
  the cycle before t0.
- Grants are zero unless stage R finished before ``pre_t0``.
- A held charge count is at most 64 and a charge count at most 96, the
  interval counts of the history saturate at 15, and the window count plus a
  charge count never wraps.
- A penalty pulse always comes with the partition penalized.

Limits
~~~~~~

- The actuator applies grants one core every ``STAGGER`` cycles. A grant
  of the previous boundary applied after the clamp has read that core's slow
  level is not seen by the clamp. The invariant needs
  32 x ``STAGGER`` + 8 to be at most the interval.
- A partition pointer advances for a pass 1 grant even when the trim later
  takes that grant away.

Monitor
-------

The monitor holds the interrupt status, the event log and the 120 activity and
energy counters. Firmware reaches it at APB offsets 0x1000 to 0x1FFF through the
register bus of the configuration unit. The unit is ``hrt_monitor`` with the
log in ``hrt_monitor_log`` and the counters in ``hrt_monitor_counters``. The log
and the counters each use one 128 x 64 one-port RAM.

Registers
~~~~~~~~~

=====================  ===========  ======  =======  ==================================================
Offset                 Name         Access  Reset    Content
=====================  ===========  ======  =======  ==================================================
0x1000                 IRQ_STATUS   W1C     0        One bit per interrupt source, see below
0x1004                 IRQ_ENABLE   RW      0        Enable per status bit
0x1008                 LOG_STATUS   RO      0        [7:0] entries (0 to 128), [31:16] dropped entries,
                                                     saturating at 0xFFFF
0x100C                 LOG_POP      WO      -        Any write removes the head entry, no effect when
                                                     empty. Reads return 0
0x1010                 LOG_DATA_LO  RO      0        Head entry bits 31:0, and latches bits 63:32.
                                                     Reads 0 and latches 0 when the log is empty
0x1014                 LOG_DATA_HI  RO      0        Bits 63:32 latched by the last LOG_DATA_LO read
0x1018                 TIMESTAMP    RO      0        Free-running cycle count, bits 31:0
0x1100 + 8i            COUNTER_LO   RO      0        Counter i (0 to 119) bits 31:0, and latches
                                                     bits 63:32
0x1104 + 8i            COUNTER_HI   RO      0        Bits 63:32 latched by the last COUNTER_LO read of
                                                     any counter
=====================  ===========  ======  =======  ==================================================

The log and the counters have one high-half latch each, shared by all entries
and counters. Firmware reads the low half first and the high half next.

An access to any other offset of the range, or a write to a read-only register,
returns an error with no effect. ``pstrb`` masks the bytes of a write to
IRQ_STATUS and IRQ_ENABLE.

Interrupts
~~~~~~~~~~

``irq_o`` is registered and equals the OR of IRQ_STATUS and IRQ_ENABLE one
cycle earlier.

=====  ===================  ======================================================
Bit    Name                 Set by
=====  ===================  ======================================================
0      COMMIT_REJECT        ``commit_reject`` pulse
1      COMMIT_APPLIED       ``commit_applied`` pulse
2      WATCHDOG             ``watchdog`` pulse
3      MIN_SCALED           ``min_scaled`` pulse
4      SENSOR_FAULT         Rising edge of any core's ``fault``
5      DROPOUT              Rising edge of any rail's ``dropout``
6      RAIL_TRIP            Any ``rail_trip`` pulse
7      CRITICAL             Rising edge of ``critical``
8      EMERGENCY            Rising edge of ``emergency``
9      HOTSPOT_INVALID      Rising edge of any ``hotspot_invalid``
10     PSTATE_TIMEOUT       Any ``pstate_timeout`` pulse
11     LOG_OVERFLOW         A dropped log entry
12     DROOP_PENALTY        Any ``penalty`` pulse
13     LOG_NONEMPTY         Level, high while the log holds entries; not cleared
                            by W1C
14     GUARD_BREAK          Any ``rail_guard`` or ``hotspot_guard`` pulse, a
                            shared-resource level set past a keep level
=====  ===================  ======================================================

``emergency`` is the synchronized ``emergency_i`` (``emergency_o`` of the
actuator) and ``critical`` is the thermal limiter's flag. A critical reading
therefore sets CRITICAL and logs EV_CRITICAL, but sets neither EMERGENCY nor
EV_EMERGENCY, although it brings every core to the emergency level.

Edge detectors reset to 0, so a level that is high when reset ends counts as a
rising edge.

Event log
~~~~~~~~~

Every event source has a pending bit. A round-robin arbiter picks one pending
bit a cycle, starting after the last one picked, and the entry is written to the
log in the next cycle. An entry is 64 bits:

==========  ==================================================================
Bits        Field
==========  ==================================================================
63:32       Timestamp of the cycle in which the entry is written
31:24       Code (``log_code_e``)
23:16       Source index
15:0        Data
==========  ==================================================================

Note that the timestamp is that of the write, not of the event. With every
source pending at once an entry can wait up to 183 cycles.

=====================  ========================  ==========  =========================
Event                  Code                      Source      Data
=====================  ========================  ==========  =========================
``droop`` pulse        EV_DROOP (0x01)           Core        0
``fault`` rise         EV_SENSOR_FAULT (0x02)    Core        0
``fault`` fall         EV_SENSOR_CLEAR (0x03)    Core        0
``rail_trip`` pulse    EV_RAIL_TRIP (0x10)       Rail        0
``dropout`` rise       EV_DROPOUT (0x11)         Rail        0
``dropout`` fall       EV_DROPOUT_CLEAR (0x12)   Rail        0
``binding`` change     EV_LIMIT_BINDING (0x13)   0           New ``binding`` value
``rail_guard`` pulse   EV_RAIL_GUARD (0x14)      Rail        0
``critical`` rise      EV_CRITICAL (0x20)        0           0
``emergency`` rise     EV_EMERGENCY (0x21)       0           0
``hotspot_over`` rise  EV_HOTSPOT_LIMIT (0x22)   Hotspot     0
``hotspot_invalid``    EV_HOTSPOT_SAFE (0x23)    Hotspot     0
rise
``hotspot_guard``      EV_HOTSPOT_GUARD (0x24)   Hotspot     0
pulse
``min_scaled`` pulse   EV_MIN_SCALED (0x30)      0           0
``penalty`` pulse      EV_DROOP_PENALTY (0x31)   Partition   0
``watchdog`` pulse     EV_WATCHDOG (0x40)        0           ``watchdog_stage``
``commit_applied``     EV_COMMIT_APPLIED         0           0
pulse                  (0x41)
``commit_reject``      EV_COMMIT_REJECT (0x42)   0           ``reject_code``
pulse
``pstate_timeout``     EV_PSTATE_TIMEOUT         Core        0
pulse                  (0x50)
=====================  ========================  ==========  =========================

An entry is dropped, counted in LOG_STATUS and flagged with LOG_OVERFLOW in two
cases:

- the log holds 128 entries when the entry is written,
- the source fires again while its pending bit is still set.

Every dropped entry counts, so one cycle can add several to LOG_STATUS (the
write to a full log and each re-fired source). The count is pipelined and
takes a drop one cycle after LOG_OVERFLOW is set in IRQ_STATUS.

Counters
~~~~~~~~

The counters are 64 bits, unsigned and wrap. Energy is in power LSBs times
cycles.

=========  ============================================================
Index      Content
=========  ============================================================
0 - 31     Energy of core i: ``estimate`` x interval of the window set
32 - 39    Energy of partition i, by the window set's ``CORE_PART``
40 - 71    Cycles with core i - 40 at an output level above 0
72 - 103   Cycles with core i - 72 stretched
104 - 111  Droops charged to partition i - 104
112 - 119  Stretch cycles charged to partition i - 112, each stretched
           cycle of core c going to ``blamed_part[c]``
=========  ============================================================

The cycle counts run in flops and are moved into the RAM once per interval by
an update walk. The walk starts two cycles after ``start[STAGE_CALIBRATE]``,
when the estimates of the window are valid, and takes every counter in index
order as one read and one write slot, 240 slots in all. A sequence aborted
before stage C still gets a walk, started at the abort, which moves the cycle
counts but adds no energy.

Each flop counter is read and restarted in its counter's read slot, so an event
in that cycle counts toward the next update and nothing is lost. When an APB
read holds the walk in a read slot, the counter is restarted in each cycle of
the slot and the slot adds up the parts, so the restart never waits on the
register bus. The walk ends
within 242 cycles plus one cycle per APB counter read served during it, and the
unit asserts that it has ended at the next t0.

Reset clears the log pointers, the dropped count and the flop counters, and a
clearing walk writes zero to the 128 counter RAM words in the first 128 cycles
after reset. Counter reads wait for it to end.

Read latency
~~~~~~~~~~~~

Cycles are counted from the first cycle in which ``valid`` is seen.

======================================  ==========================================
Access                                  ``ready``
======================================  ==========================================
Write, or read of IRQ_STATUS,           Next cycle
IRQ_ENABLE, LOG_STATUS, LOG_DATA_HI,
TIMESTAMP, COUNTER_HI, LOG_POP
Error (another offset, or a write to    Next cycle
a read-only register)
LOG_DATA_LO read                        Second cycle
COUNTER_LO read                         Second cycle, or third when the walk
                                        holds a write slot
COUNTER_LO read in the first 128        After the clearing walk, at most 131
cycles after reset                      cycles
======================================  ==========================================

A write takes effect at the end of the first cycle of ``valid``, one cycle
before ``ready``. For an APB write set up in cycle S that is the end of A1, so
the register holds the new value from S + 2 and ``irq_o`` follows in S + 3.
An error answered in the next cycle gives an APB access with two wait states.

An APB counter read takes the RAM port between two read-modify-write pairs, so
it is never held back by more than one write slot. A COUNTER_LO read takes the
counter RAM port in A1, or in A1 + 1 when A1 is a write slot of the walk, and a
read that takes the port in the cycle the walk would start delays the walk by
one cycle.

Ports
~~~~~

=====================  =========  ==============================================
Port                   Direction  Use
=====================  =========  ==============================================
``win_interval_i``     in         ``INTERVAL`` of the window set, for the core
                                  energy counters
``win_core_part_i``    in         ``CORE_PART`` of the window set, for the
                                  partition energy counters
``seq_i``              in         ``start[STAGE_CALIBRATE]``, ``t0``, ``abort``
``reg_req_i``          in         Register bus from the configuration unit
``reg_rsp_o``          out        Answer on the register bus
``events_i``           in         Log and interrupt sources
``throttle_i``         in         Output level of each core
``stretch_i``          in         Stretch of each core
``est_i``              in         ``estimate``, for the energy counters
``charge_count_i``     in         Droop charges of each partition in the cycle
``blamed_part_i``      in         Partition charged for each core's stretch
``irq_o``              out        Registered interrupt
=====================  =========  ==============================================

Where requests meet
~~~~~~~~~~~~~~~~~~~

==========================================  ============================================
Requests                                    Outcome
==========================================  ============================================
W1C of a status bit and a set of the same   The set wins
bit in one cycle
Counter read and the update of that         Read and update never split a pair. The read
counter                                     returns the old value or the new one, and
                                            both halves come from one RAM read
Log pop and a new entry in one cycle        Both take effect. A full log drops the entry,
                                            because the pop is not seen until the cycle
                                            after
LOG_DATA_LO read and a log write in one     The read goes first, and the write waits one
cycle                                       cycle with its pending bit already cleared
Event while its pending bit is set          The event is dropped and counted
==========================================  ============================================

Limits
~~~~~~

- The 64-bit add of the write slot sits in one cycle after the RAM output and
  is the longest path of the unit. It has not been timed.
- A walk started by an abort late in an interval, with a watchdog limit close
  to the interval, can run past the next t0 and trip the deadline assertion.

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
same cycle                                     its converted size, and never below the raised source
Emergency, trip or droop raise during a stage  The raise applies at once; grants computed earlier are applied
                                               as decrements and cannot undo it
Two droops on one rail in one cycle            Both are charged, and both counts come out in one cycle
=============================================  ===============================================================

Errors and their outcomes
-------------------------

====================================================  ======================================================================
Condition                                             Outcome
====================================================  ======================================================================
Sensor code out of range or stuck                     Safe throttle level, running hold finished, no new stretch, no
                                                      propagation, sticky status, log entry, interrupt
Regulator sample missing past ``DROPOUT_TIMEOUT``     Rail marked dropped out, its calibration frozen, its budget held, its
                                                      calibrated estimate replaces its measurement, log entry, interrupt;
                                                      two good samples restore it
Thermal reading out of range or stale                 Sensor excluded; a hotspot with no valid sensor goes to
                                                      ``HOTSPOT_SAFE_LEVEL``
Reading above ``CRITICAL_LIMIT``, emergency input      Emergency level on every core, released only through grants
Budget below the sum of minimums                      Minimums scaled to the budget, interrupt
Stage over its watchdog limit, or a boundary          Rest of the sequence aborted, no grants, interrupt
before the sequence ends
P-state acknowledge missing past the timeout          Request kept valid, interrupt, log entry
Commit rejected                                       Active set unchanged, reason code, interrupt
====================================================  ======================================================================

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

A step that raises power at a constant issue rate, such as a change of
instruction mix, does so within a cycle, before any interval loop can act, and
the short-window average carries that rise for several intervals. After such
a step the short-window overshoot is counted from the first rail sample, at
or after the start of the third interval after the step, at which the
short-window average is within 2% of the limit. Earlier samples are not
counted. A step after which the average never comes within 2% of the limit
misses the target. Settling is measured as for any other step.
