Monitor
=======

The monitor holds the interrupt status, the event log and the 120 activity and
energy counters. Firmware reaches it at APB offsets 0x1000 to 0x1FFF through the
register bus of the configuration unit. The unit is ``hrt_monitor`` with the
log in ``hrt_monitor_log`` and the counters in ``hrt_monitor_counters``. The log
and the counters each use one 128 x 64 one-port RAM.

Registers
---------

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
----------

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
=====  ===================  ======================================================

Edge detectors reset to 0, so a level that is high when reset ends counts as a
rising edge.

Event log
---------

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
source pending at once an entry can wait up to 171 cycles.

=====================  ======================  ==========  =========================
Event                  Code                    Source      Data
=====================  ======================  ==========  =========================
``droop`` pulse        EV_DROOP (0x01)         Core        0
``fault`` rise         EV_SENSOR_FAULT (0x02)  Core        0
``fault`` fall         EV_SENSOR_CLEAR (0x03)  Core        0
``rail_trip`` pulse    EV_RAIL_TRIP (0x10)     Rail        0
``dropout`` rise       EV_DROPOUT (0x11)       Rail        0
``dropout`` fall       EV_DROPOUT_CLEAR (0x12) Rail        0
``binding`` change     EV_LIMIT_BINDING (0x13) 0           New ``binding`` value
``critical`` rise      EV_CRITICAL (0x20)      0           0
``emergency`` rise     EV_EMERGENCY (0x21)     0           0
``hotspot_over`` rise  EV_HOTSPOT_LIMIT (0x22) Hotspot     0
``hotspot_invalid``    EV_HOTSPOT_SAFE (0x23)  Hotspot     0
rise
``min_scaled`` pulse   EV_MIN_SCALED (0x30)    0           0
``penalty`` pulse      EV_DROOP_PENALTY (0x31) Partition   0
``watchdog`` pulse     EV_WATCHDOG (0x40)      0           ``watchdog_stage``
``commit_applied``     EV_COMMIT_APPLIED       0           0
pulse                  (0x41)
``commit_reject``      EV_COMMIT_REJECT (0x42) 0           ``reject_code``
pulse
``pstate_timeout``     EV_PSTATE_TIMEOUT       Core        0
pulse                  (0x50)
=====================  ======================  ==========  =========================

An entry is dropped, counted in LOG_STATUS and flagged with LOG_OVERFLOW in two
cases:

- the log holds 128 entries when the entry is written,
- the source fires again while its pending bit is still set.

Counters
--------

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
in that cycle counts toward the next update and nothing is lost. The walk ends
within 242 cycles plus one cycle per APB counter read served during it, and the
unit asserts that it has ended at the next t0.

Reset clears the log pointers, the dropped count and the flop counters, and a
clearing walk writes zero to the 128 counter RAM words in the first 128 cycles
after reset. Counter reads wait for it to end.

Read latency
------------

Cycles are counted from the first cycle in which ``valid`` is seen.

======================================  ==========================================
Access                                  ``ready``
======================================  ==========================================
Write, or read of IRQ_STATUS,           Next cycle
IRQ_ENABLE, LOG_STATUS, LOG_DATA_HI,
TIMESTAMP, COUNTER_HI, LOG_POP
LOG_DATA_LO read                        Second cycle
COUNTER_LO read                         Second cycle, or third when the walk
                                        holds a write slot
COUNTER_LO read in the first 128        After the clearing walk, at most 131
cycles after reset                      cycles
======================================  ==========================================

An APB counter read takes the RAM port between two read-modify-write pairs, so
it is never held back by more than one write slot.

Where requests meet
-------------------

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
------

- The 64-bit add of the write slot sits in one cycle after the RAM output and
  is the longest path of the unit. It has not been timed.
- A walk started by an abort late in an interval, with a watchdog limit close
  to the interval, can run past the next t0 and trip the deadline assertion.
