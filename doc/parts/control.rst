Configuration and sequencing
============================

The configuration unit is the only APB4 slave of the block. It holds three
copies of the configuration: the shadow set that firmware writes, the active
set that every unit uses, and the window set that the interval stages use for
the window that has just ended. The sequencer divides time into control
intervals and walks the stages of each interval in order under a watchdog.

Cycle t is the cycle between rising edges t and t+1. An input in cycle t is
sampled at edge t+1, and an output in cycle t is valid from edge t. Cycle 0 is
the first cycle in which the internal reset is released.

APB timing
----------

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
~~~~~~

``pslverr`` is returned in exactly these cases, with no effect on any
register:

- an address that is not in the register map (0x0014 to 0x00FF, 0x0650 to
  0x07FF, the gaps of the status range, 0x0C00 to 0x0FFF and 0x2000 up)
- a write to ``ID``, ``VERSION``, ``COMMIT_STATUS`` or a status register
- a write to a shadow register or to ``COMMIT`` while a commit is pending
- a write to a register whose lock bit is set
- an error answer from the monitor

A read of ``COMMIT`` returns zero without an error. A write to ``COMMIT`` with
bit 0 clear, or with ``pstrb[0]`` clear, does nothing and returns no error.

Locks
~~~~~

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
-------------

Let w be the cycle A1 of a write of 1 to ``COMMIT`` bit 0. The shadow set at
the end of cycle w is the set that is checked and later applied.

==============================  ================================================================
Cycle                           Event
==============================  ================================================================
w + 1                           ``COMMIT_STATUS`` pending set. Shadow and ``COMMIT`` writes whose
                                setup cycle is w + 1 or later are refused.
w + 1 to w + 4                  The check runs in four registered stages: field compares and pair
                                sums of the enabled minimums, quad sums, total, then the compare
                                of the total with both limits less the reserve and the priority
                                of the reasons.
w + 5, rejected                 ``commit_reject_o`` pulses with ``reject_code_o``. Pending clears,
                                ``COMMIT_STATUS`` shows the code in [7:4] and sets [8], clears [9].
w + 5, accepted                 ``COMMIT_STATUS`` [1] set, the commit waits for a boundary.
T, the first boundary at or     The shadow set is copied to the active set at the end of T, after
after w + 5                     the window set has taken the old active values.
T + 1                           New active set on ``cfg_o``. ``commit_applied_o`` pulses, pending
                                and [1] clear, [9] set, [8] clears.
==============================  ================================================================

A boundary that falls in w + 1 to w + 4 does not apply the commit, which waits
for the next one. The reason code in [7:4] is kept until the next rejection or
a reset. The reset configuration passes the check.

The check takes the first failing reason in the order RESERVE, MIN_SUM, then
codes 3 to 10. RESERVE goes first because the limits less the reserve have
wrapped when it fails. The sum of the minimums is 23 bits wide, so it cannot
overflow. ``ISSUE_EVENT`` is 4 bits wide and can never exceed 15, so code 10
has no hardware compare for it.

Window set
~~~~~~~~~~

At every boundary T the window set (``INTERVAL``, ``EST_OFFSET``,
``EST_SCALE``, ``EST_WEIGHT``, ``EST_BIAS``, ``RATE_SCALE``, ``CORE_PART``) is
copied from the active set at the end of T. Both ``win_o`` and ``cfg_o`` change
together from T + 1, and after a commit at T the window set holds the values
that were active before it for one interval.

Sequencer timing
----------------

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
~~~~~~~~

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
