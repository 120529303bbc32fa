Allocator
=========

The allocator (``hrt_allocator``) runs stage A of the interval sequence. It
turns the package budget, the four rail budgets and the per-core demands into a
share per partition and a budget and guaranteed portion per core. All the
arithmetic is unsigned fixed point in the power format (1/256 W per LSB), and
every quotient and product rounds down, so no result can exceed the budget it
was cut from.

The datapath has four parts:

- a demand accumulator with one lane per rail
- a lambda search (``hrt_allocator_search``) with eight weight multipliers, a
  clamp stage, an adder tree and a budget compare, each stage registered
- four ``hrt_divider`` lanes for the reciprocals and ratios
- a bank of eight registered 20 x 20 multipliers with a lane adder tree
  (``hrt_allocator_bank``) for the split, the rail sums and the rail cut

Ports
-----

=====================  ===  ==========================================================
Port                   Dir  Use
=====================  ===  ==========================================================
``cfg_i``              in   ``core_part``, ``part_enable``, ``part_weight``,
                            ``part_min``, ``part_cap``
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
---------------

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
~~~~~~~~~~~~~~~~~~~~~

We compare with the exact weighted max-min share ``s*(p)``, which is the same
clamp with a real-valued lambda that makes the shares sum to exactly ``B``.
Each share differs from ``s*(p)`` by less than 8 LSB (1/32 W). Rounding the
product down costs under 1 LSB per partition, and an 8-bit lambda fraction costs
under ``w(p)/256`` LSB. When the chosen lambda lies above the exact one, the
excess of one partition is bounded by the rounding loss of the other seven.
The 1% allocation target therefore holds for any package budget of 3.2 W
(800 LSB) or more. The scaled case is within 2 LSB of ``lo(p) x B / sum(lo)``.

Minimum scaling
~~~~~~~~~~~~~~~

When the minimums do not fit, every partition gets its lo scaled by the same
ratio ``k``, and that scaled value is also the partition's guaranteed amount
for the split. ``min_scaled_o`` pulses with ``done_o``, and
``min_scaled_flag_o`` is set at the same time and cleared by the next allocation
that does not scale. Note that the flag is level status, while the interrupt
and the log entry come from the pulse.

Split across cores
------------------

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
--------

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
-----

``core_alloc_o[c].above`` is set when the core's partition has ``s(p) > lo(p)``
or the rail cut lowered the core's budget. A ratio below one lowers every
nonzero part, so a core counts as cut when its rail was limited and it had an
above-guaranteed part (first case) or any budget at all (second case). In the
scaled case no partition is above lo.

Invariants
----------

The following hold at every ``done_o`` and are asserted in the RTL:

- the core budgets sum to at most ``package_budget_i`` as captured at start
- the shares sum to at most the same budget
- the cores of each rail sum to at most the captured ``rail_budget_i[r]``
- the cores of each partition sum to at most ``share_o[p]``
- every core's guaranteed portion is at most its budget

Cycles
------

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
---------------

``seq_i.abort`` returns the allocator and its search to idle in the next cycle.
No ``done_o`` follows and the outputs keep the last completed allocation.
Divider lanes that are still busy finish on their own and are restarted by the
next allocation. Reset clears every output to 0, which the actuator reads as no
budget.

Timing notes
------------

- Every multiply sits alone between registers. The weight multiply is 8 x 28
  bits and the shared bank 20 x 20 bits.
- The budget compare of the search adds the last two tree sums and the inverted
  budget through one carry-save row, so it costs one carry chain.
- Bounds (three compares and a mux), the leading-zero count with its shift, and
  each divider digit (three parallel subtracts) each take one cycle.
- There is no divide operator. The divider lanes are radix-4 and run 10 digit
  cycles per 20-bit quotient.

Sequential divider
------------------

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
------------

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
