Implementation
==============

We run the stock OpenROAD flow with the ASAP7 platform from a work folder
under ``/tmp`` (``syn/syn.mk``). One ``syn/config.mk`` and one
``syn/constraint.sdc`` serve the full design and every unit, which ``UNIT``
names. The clock is 2,222 ps (450 MHz) with 50 ps of uncertainty, and every
slack is given at the slow (WC) and fast (BC) corners. Synthesis slack is
taken with ideal clocks and without recovery and removal checks, because the
clock and reset trees are not built yet.

Every figure names the make target that measured it and the commit of the RTL
it was measured on. A run that did not finish says so.

Constraints
-----------

The SDC budgets every port with separate maximum and minimum delays:

==============================  ==================  ==================  ======================================================
Ports                           Input delay         Output delay        Reason
                                max / min (ps)      max / min (ps)
==============================  ==================  ==================  ======================================================
Full design, chip ports         667 / 20            667 / 20            The cores, regulators and sensor bus use 30 percent of
                                                                        the period on their side.
Unit run, every port            889 / 20            1,333 / -20         Each unit-to-unit or unit-to-pad path is split at 40
                                                                        percent of the period, and hold at 20 ps, measured from
                                                                        the clock pin of one of the unit's flops, which stands
                                                                        for the neighbouring flop on the same balanced tree.
``emergency_i``, ``rst_ni``     false path                              Two-flop synchronizer, and a unit's reset release is
                                                                        timed at the top level where its tree is built.
==============================  ==================  ==================  ======================================================

A unit's die is sized by ``syn/die_area.sh`` for its cells at 45 percent and
for its port count, with pins on M4 to M7, because the shared configuration
struct alone is 3,881 bits. ``make pnr`` stops after synthesis above 40,000
cells. Hold is repaired with a 10 ps margin (``HOLD_SLACK_MARGIN``), because
slack repaired to zero on the global-route parasitics moved by up to 11 ps
once the detailed routes were extracted.

``scripts/synth_report.sh`` times a synthesized netlist in both corners and
lists the cells and area of each kept module. It also groups the worst 3,000
WC setup endpoints by start and end point, with every bus and instance index
replaced by a star, and prints the cells of the worst path of each group and
the modules they lie in. ``scripts/pnr_report.sh`` checks a routed unit and
fails on a missing report or section, an unparsed line, an unrouted net, a
router DRC count above zero or a negative slack in either corner.

Full design
-----------

Synthesis at b74b410
~~~~~~~~~~~~~~~~~~~~

``make synth`` on the RTL of commit b74b410 ran Yosys for 93 minutes at four
cores, 4.26 GB at its peak (work folder ``/tmp/physical_full_synth``). A first
start on the same RTL was stopped by the kernel after 37 minutes, when the
machine ran out of memory.

=================  ==============================================================
Figure             Value
=================  ==============================================================
Cells              977,713
Area               124,013.6 um2
WC setup           -422.8 ps, TNS -16,082.7 ps
WC hold            -48.9 ps, TNS -30,415.2 ps, before clock tree and hold repair
BC setup           +946.5 ps, TNS 0
BC hold            -43.5 ps, TNS -172,486.7 ps, before clock tree and hold repair
Endpoints          85,920
=================  ==============================================================

Cells and area of each unit with its submodules, from the hierarchical
statistics of the same run. The top level holds 5 cells of its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Area (um2)
     - Main parts
   * - ``hrt_sequencer``
     - 1
     - 889
     - 130.3
     - -
   * - ``hrt_monitor``
     - 1
     - 22,030
     - 3,566.2
     - ``hrt_monitor_counters`` 17,622, ``hrt_monitor_log`` 3,503
   * - ``hrt_droop_agent``
     - 32
     - 35,725 (1,116 to 1,129 each)
     - 4,817.9
     - -
   * - ``hrt_thermal_limiter``
     - 1
     - 54,696
     - 7,210.4
     - 8 x ``hrt_pi_loop`` 2,584
   * - ``hrt_actuator``
     - 1
     - 64,078
     - 7,626.7
     - 32 x ``hrt_actuator_pstate`` 563, ``hrt_actuator_search`` 15,032
   * - ``hrt_ramp_limiter``
     - 1
     - 77,752
     - 9,646.1
     - ``hrt_ramp_blame`` 19,068
   * - ``hrt_calibration``
     - 1
     - 78,184
     - 9,809.7
     - -
   * - ``hrt_allocator``
     - 1
     - 91,201
     - 11,698.3
     - ``hrt_allocator_bank`` 20,345, ``hrt_allocator_search`` 13,045, 4 x ``hrt_divider`` 1,335
   * - ``hrt_limit_controller``
     - 1
     - 105,831
     - 13,487.5
     - 4 x ``hrt_rail_guard`` 20,262 to 21,021, 2 x ``hrt_pi_loop`` 5,451
   * - ``hrt_config``
     - 1
     - 135,567
     - 15,571.7
     - ``hrt_config_regs`` 51,539, ``hrt_config_check`` 48,841
   * - ``hrt_activity_estimator``
     - 1
     - 311,755
     - 40,448.0
     - 8 x ``hrt_estimator_counters`` 16,074 to 16,082, 8 x ``hrt_estimator_mac`` 9,021, 8 x ``hrt_estimator_scale`` 7,439 to 7,619, ``hrt_estimator_leakage`` 19,666, ``hrt_estimator_post`` 8,493

Five start and end groups miss WC setup. The worst four are the package
loops again. A field of the active configuration (bit 1399 for PL1, 1375 for
PL2) goes through the target select and the ceiling in ``u_limit_controller``
(29 cells) and through the PI block's output cap (26 cells). The worst path
has 56 cells, 18 of them adder cells, and arrives at 2,556.8 ps.

==========================================================  ====================================  ============  =========
Start                                                       End                                   WC slack      Endpoints
==========================================================  ====================================  ============  =========
``u_config/u_regs/active_o``                                ``u_pl1_loop/out_max_q``              -422.8 ps     18
``u_config/u_regs/active_o``                                ``u_pl1_loop/rise_q``                 -389.9 ps     21
``u_config/u_regs/active_o``                                ``u_pl2_loop/out_max_q``              -237.3 ps     18
``u_config/u_regs/active_o``                                ``u_pl2_loop/rise_q``                 -223.1 ps     18
``u_sequencer/seq_o``                                       ``u_actuator/slow_level_o``           -88.5 ps      128
==========================================================  ====================================  ============  =========

The fifth is new. A sequencer output goes through 26 cells of the actuator's
slow level logic into every bit of ``slow_level_o``. Every other group has at
least +220.8 ps, the first of them inside the ramp limiter
(``clamp_step`` to ``product_whole``).

Earlier run
~~~~~~~~~~~

``make synth`` on the RTL before the calibration rule, the ramp limiter's trip
hold and P-state slots, the allocator's size parameters and the rail guard's
settings registers ran for 67 minutes at two cores, 3.5 GB at its peak. Two
earlier starts were stopped by the kernel when the machine ran out of memory.

=================  ==============================================================
Figure             Value
=================  ==============================================================
Cells              928,375
Area               118,063.0 um2
WC setup           -534.7 ps, TNS -20,148.6 ps
WC hold            -48.9 ps, TNS -30,238.9 ps, before clock tree and hold repair
BC setup           +887.1 ps, TNS 0
BC hold            -43.5 ps, TNS -169,851.0 ps, before clock tree and hold repair
Endpoints          83,537
=================  ==============================================================

The WC setup miss is in the package loops. The PL1 limit of the active
configuration goes through the PL1 hold compare and the target select into the
ceiling (two saturating adds and a minimum), and from there through the PI
block's output cap into ``u_pl1_loop/out_max_q``, 2,668.7 ps in all. The
full synthesis before it, on RTL from before the present package loops, had
+264.0 ps.

Cells and area of each unit with its submodules, from the hierarchical
statistics of the same run:

==========================  =========  ============================  ==========  ============================================================================================================
Unit                        Instances  Cells                         Area (um2)  Main parts
==========================  =========  ============================  ==========  ============================================================================================================
``hrt_sequencer``           1          889                           130.3
``hrt_monitor``             1          22,155                        3,568.2     counters 17,712, log 3,536, two RAM macros
``hrt_droop_agent``         32         35,725 (1,116 to 1,129 each)  4,817.7
``hrt_calibration``         1          47,342                        5,874.4
``hrt_thermal_limiter``     1          54,728                        7,205.4     8 hotspot loops of 2,584
``hrt_actuator``            1          55,575                        6,768.4     search 15,032, 32 P-state blocks of 563
``hrt_ramp_limiter``        1          65,268                        8,356.6     blame 19,031
``hrt_allocator``           1          91,254                        11,669.0    bank 20,345, search 13,234, 4 dividers of 1,335
``hrt_limit_controller``    1          109,599                       13,714.1    4 rail guards of 16,545 to 17,020 and their rail loops of 4,665, 2 package loops of 5,451
``hrt_config``              1          133,804                       15,497.2    registers 51,415, commit check 49,503
``hrt_activity_estimator``  1          312,031                       40,460.7    8 counter blocks of about 16,100, 8 MACs of 9,021, 8 scale blocks of about 6,200, leakage 19,666, post 8,493
==========================  =========  ============================  ==========  ============================================================================================================

The estimator is 34% of the area. Its counters and window copies are
required, and the staging registers, mux trees and per-core datapaths that the
cluster pipeline could share were taken out earlier (the estimator section of
the interface specification). The commit check with code 11 is 50,158 cells
and 5,850 um2 synthesized alone in ``hrt_config``.

Units
-----

Figures from synthesis alone, in um2 and ps. A module alone has every port
budgeted as a unit port, so a path from a port that is fed by a flop inside
its unit shows less slack here than it has in the unit. A row without a
commit was measured on the RTL of the earlier full synthesis.

===========================================================  =======  ========  ========  =======  ========  =======  ===============================================
Unit, slice or module                                        Cells    Area      WC setup  WC hold  BC setup  BC hold  Make target
===========================================================  =======  ========  ========  =======  ========  =======  ===============================================
``hrt_estimator_post``, before the select registers          9,190    1,060.4   -266.9    +8.5     +542.4    -25.8    ``make synth UNIT=hrt_estimator_post``
``hrt_estimator_post``, after                                8,730    1,011.9   +188.2    -21.6    +765.2    -26.6    ``make synth UNIT=hrt_estimator_post``
``hrt_estimator_leakage``, before                            19,359   2,277.5   -36.3     -39.3    +661.2    -35.4    ``make synth UNIT=hrt_estimator_leakage``
``hrt_estimator_leakage``, after                             19,375   2,284.7   +68.7     -39.3    +708.8    -35.4    ``make synth UNIT=hrt_estimator_leakage``
``hrt_estimator_mac``                                        8,980    1,015.4   +11.0     -48.9    +678.2    -40.0    ``make synth UNIT=hrt_estimator_mac``
``hrt_estimator_counters``                                   16,067   2,270.3   +226.4    -34.0    +772.3    -32.9    ``make synth UNIT=hrt_estimator_counters``
``hrt_estimator_scale``                                      7,415    916.3     +56.0     -24.5    +697.2    -29.7    ``make synth UNIT=hrt_estimator_scale``
``hrt_estimator_cluster_slice``                              32,636   4,220.7   +60.5     -48.9    +695.7    -40.0    ``make synth UNIT=hrt_estimator_cluster_slice``
``hrt_config`` (with code 11)                                133,676  15,540    +465.7    -20.6    +782.7    -28.1    ``make synth UNIT=hrt_config``
``hrt_actuator`` (at 9ac008c)                                54,674   6,676.0   +86.2     -48.9    +691.5    -40.0    ``make synth UNIT=hrt_actuator``
``hrt_calibration`` (at 9ac008c, before the two-level rule)  47,080   5,850.6   -210.8    -19.4    +574.3    -27.1    ``make synth UNIT=hrt_calibration``
``hrt_thermal_limiter`` (at 9ac008c)                         57,747   7,541.4   +471.2    -48.9    +699.1    -40.0    ``make synth UNIT=hrt_thermal_limiter``
``hrt_ramp_limiter`` (at 9ac008c)                            65,654   8,438.0   -433.4    -48.9    +457.5    -40.0    ``make synth UNIT=hrt_ramp_limiter``
``hrt_allocator`` (at 9ac008c)                               92,208   11,745.5  +95.6     -36.7    +707.2    -34.3    ``make synth UNIT=hrt_allocator``
``hrt_limit_controller`` (at 9ac008c)                        111,541  13,918.8  -1,239.1  -48.9    +86.0     -40.0    ``make synth UNIT=hrt_limit_controller``
``hrt_rail_guard``, before the settings registers            21,362   2,657.2   -212.2    -48.9    +546.7    -40.0    ``make synth UNIT=hrt_rail_guard``
``hrt_rail_guard``, after                                    20,050   2,561.9   +178.7    -48.9    +758.9    -40.0    ``make synth UNIT=hrt_rail_guard``
``hrt_allocator_divider_slice``                              5,340    678.3     +623.7    -21.7    +738.2    -27.9    ``make synth UNIT=hrt_allocator_divider_slice``
``hrt_limit_package_slice``                                  11,577   1,492.0   +204.1    -19.4    +673.5    -27.1    ``make synth UNIT=hrt_limit_package_slice``
``hrt_allocator_search``                                     13,229   1,706.0   -46.1     -19.4    +651.3    -27.1    ``make synth UNIT=hrt_allocator_search``
``hrt_actuator_search``                                      14,447   1,760.8   +230.2    +5.2     +776.2    -25.8    ``make synth UNIT=hrt_actuator_search``
``hrt_actuator_pstate_slice``                                17,455   2,059.8   +523.5    -17.3    +688.6    -25.8    ``make synth UNIT=hrt_actuator_pstate_slice``
``hrt_ramp_blame``                                           19,015   2,749.7   -343.8    -48.9    +507.6    -40.0    ``make synth UNIT=hrt_ramp_blame``
``hrt_allocator_bank``                                       20,459   2,601.2   +686.1    -48.9    +765.1    -40.0    ``make synth UNIT=hrt_allocator_bank``
``hrt_thermal_hotspot_slice``                                22,171   2,998.5   +536.7    -19.4    +695.0    -27.1    ``make synth UNIT=hrt_thermal_hotspot_slice``
===========================================================  =======  ========  ========  =======  ========  =======  ===============================================

Hold slack before the clock tree is built is mostly negative, because the
20 ps minimum input delay meets 50 ps of uncertainty and ideal clocks. The
select registers cost stage E one cycle (86 of its 90).

The WC setup misses at unit level are these:

- In the ramp limiter the 16-term window sum of the blame history feeds the
  compare with ``BLAME_COUNT`` and then every history and penalty register,
  so the sum needs a register stage.
- In the calibration unit a 4-input add of the estimates follows the port
  budget (the unit was rewritten after this run and not synthesized again).
- In the allocator search the weight goes straight into a multiply
  (+95.6 ps inside the allocator).
- The limit controller's path is the PL1 target and ceiling path of the full
  design, with the unit's port budget on top.

After the timing fixes
~~~~~~~~~~~~~~~~~~~~~~

The units below were synthesized alone again after their changes in this
revision, each on the commit given. The full design was not synthesized
after these changes.

====================================================  =======  ========  ==================  =======  ========  =======
Unit (commit)                                         Cells    Area      WC setup (TNS)      WC hold  BC setup  BC hold
====================================================  =======  ========  ==================  =======  ========  =======
``hrt_limit_controller`` (8f332a6), targets and       105,858  13,487.1  +77.0               -48.9    +621.8    -40.0
ceilings registered ahead of the loops
``hrt_ramp_blame`` (f88e3c1), older window counts     22,205   3,128.0   -110.7 (-1,994.8)   -48.9    +614.1    -40.0
summed a cycle ahead
``hrt_ramp_blame`` (f643bd4), ``BLAME_INTERVALS``     23,179   3,234.0   +190.3              -48.9    +650.6    -40.0
registered
``hrt_allocator_search`` (3f62cee), weights           12,790   1,700.1   +286.2              -48.9    +784.1    -40.0
registered at the port
``hrt_monitor`` (1e6d34c), counters restarted on      21,886   3,536.6   -180.2 (-7,316.8)   -48.9    +589.4    -56.5
the read slot
``hrt_monitor`` (e992ce9), energy partition looked    21,787   3,529.1   -152.1 (-529.2)     -48.9    +594.1    -56.5
up in the read slot
``hrt_calibration`` (b74b410), before its change      78,672   9,872.5   -63.2 (-338.6)      -36.7    +516.5    -34.3
``hrt_rail_guard`` (3177253), live-excess response    27,575             -117.3
``hrt_rail_guard`` (9ae37fc), guaranteed portion      27,766   3,646.1   +195.3              -48.9
registered ahead of its multiply
``hrt_actuator`` (4fdb6fd), step-up compensation      66,851             -522.7
and grants in slots
``hrt_actuator`` (d8eca2e), each grant case worked    66,955   7,968.9   +107.4 (0)          -48.9              -40.0
out from registers
``hrt_config`` (f2c5453), sequential commit check     92,319   10,549.5  +714                -20.6              -28.1
(the check alone 5,689 cells, 691.4 um2)
``hrt_ramp_limiter`` (94b89e7), grants in slots       84,574   10,428.1  -533.2              -48.9    +411.5    -40.0
(TNS -362,443.3 ps)
``hrt_thermal_limiter`` (94b89e7), live-above         58,025   7,596.1   +521.9              -48.9    +699.1    -40.0
escalation order
``hrt_allocator_demand`` (79c6e39), demand lanes,     17,452   2,284.0   +309.7              -9.0     +784.1    -25.0
bounds and reciprocals
``hrt_allocator_collect`` (79c6e39), shares, core     28,924   3,716.1   +495.8              -20.1    +734.6    -27.7
budgets, rail cut and outputs
====================================================  =======  ========  ==================  =======  ========  =======

Empty cells were not reported by the run. Every figure is from
``make synth UNIT=<unit>``. The monitor still misses WC setup on the path from
the estimate input through the 32-way estimate select and the multiply by the
interval into the core energy accumulators. The ramp limiter misses by
533.2 ps on paths from ``cfg_i`` and ``seq_i`` into ``slack_term``,
``clamp_slack``, ``product_whole`` and ``room``, which carry the unit's 889 ps
input budget. In the full synthesis at the start of this revision the same
groups, fed by registers, had +220.8 to +264.5 ps, so whether they fail in the
full design after the grant change is not known. The calibration unit (its
estimate pairs now added behind the port register, a9a107a) synthesized to
79,012 cells and 9,930.9 um2 on 94b89e7, but ``scripts/synth_report.sh`` stopped
with "no top module" on its statistics, which list no submodule, so its slack
was not read and that run counts as failed. The estimator counters were not
synthesized after their change.

The allocator was split for layout into the demand block
(``hrt_allocator_demand``), the bank behind its operand select
(``hrt_allocator_multiply``) and the collection block
(``hrt_allocator_collect``). Its ports keep the same cycles (``make
unit-allocator`` passes unchanged, 172 cycles in the search case). The operand
select was placed with the bank's operand registers rather than in the
collection block, because a path from a block input through the select to a
block output would carry both unit port budgets, which add up to the whole
period. The demand and collection blocks hold 46,376 cells together.
``hrt_allocator_multiply`` and the whole unit were not synthesized after the
split. The allocator proof (``formal/allocator``, with its bindings moved to
the new blocks) was run once on 79c6e39. Its base case passed and its induction
was still open at the 3,600 s limit, so the proof counts as failed there.

Layout
------

No layout ran on the RTL of b74b410. The figures below were measured on
earlier RTL, and every run used two cores.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (um2)
     - Setup WNS / TNS, WC and BC
     - Hold WNS / TNS, WC and BC
     - DRC
     - Unrouted nets
     - Wall time
     - Peak memory
     - Result
   * - ``make pnr UNIT=hrt_droop_agent``, second attempt (hold repaired to 0)
     - 1,470
     - 178.8
     - +319.6 / 0, +739.4 / 0
     - +57.5 / 0, -4.5 / -20.3
     - 0
     - 0
     - 2,707 s
     - 2,544 MB
     - fail
   * - ``make pnr UNIT=hrt_droop_agent``, third attempt (10 ps hold margin)
     - 1,571
     - 186.5
     - +291.5 / 0, +718.1 / 0
     - +56.1 / 0, -0.2 / -0.2
     - 0
     - 0
     - 1,724 s
     - 1,948 MB
     - fail, one endpoint (``primed_q[1]``)
   * - ``make pnr UNIT=hrt_sequencer``
     - 1,494
     - 174.7
     - +568.0 / 0, +717.8 / 0
     - +58.1 / 0, +6.2 / 0
     - 0
     - 0
     - 1,715 s
     - 1,838 MB
     - pass
   * - ``make pnr UNIT=hrt_estimator_post``
     - 10,953
     - 1,176.3
     - +61.5 / 0, +715.9 / 0
     - +52.3 / 0, +5.7 / 0
     - 0
     - 0
     - 2,499 s
     - 3,134 MB
     - pass
   * - ``make pnr UNIT=hrt_estimator_leakage``
     - 23,249
     - 2,572.6
     - +31.7 / 0, +704.7 / 0
     - +56.1 / 0, +3.8 / 0
     - 0
     - 0
     - 4,107 s
     - 5,968 MB
     - pass
   * - ``make pnr UNIT=hrt_rail_guard``, before the settings registers
     - 20,512 after synthesis
     -
     - WC -435.5 / -19,280.7 at global route
     -
     -
     -
     -
     -
     - not finished, fails setup
   * - ``make pnr UNIT=hrt_rail_guard``, with the settings registers
     - 20,050 after synthesis
     -
     - WC +64.2 / 0 at global route
     -
     - 353 after the second pass of detailed routing
     -
     - over 5,286 s to global route
     - 6.2 GB in detailed routing
     - not finished, stopped in detailed routing
   * - ``make pnr UNIT=hrt_monitor``
     - 21,521 after synthesis (3,506.3 um2)
     -
     - WC -382.2 / -58,610.0 at detailed placement, -336.0 on 305 endpoints after clock tree repair
     -
     -
     -
     - 49 min to the stop
     - 844 MB
     - fails setup, stopped after the clock tree
   * - ``make pnr UNIT=hrt_allocator_divider_slice``
     - 6,574
     - 761.7
     - +534.6 / 0, +707.8 / 0
     - +46.7 / 0, +6.1 / 0
     - 0
     - 0
     - 2,110 s
     - 3,324 MB
     - pass

The units and slices of layout are these:

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Laid out as
     - Result
   * - ``hrt_droop_agent``
     - 32
     - one agent
     - fails BC hold by 0.2 ps
   * - ``hrt_sequencer``
     - 1
     - whole
     - pass
   * - ``hrt_activity_estimator``
     - 1
     - ``hrt_estimator_post``, ``hrt_estimator_leakage``, ``hrt_estimator_cluster_slice`` (one of eight)
     - post and leakage pass, the cluster slice was not run
   * - ``hrt_monitor``
     - 1
     - whole
     - fails WC setup by 336.0 ps after the clock tree (``reg_req_i`` through the counter read decode into ``u_counters/stretch_charged``), stopped there
   * - ``hrt_limit_controller``
     - 1
     - ``hrt_rail_guard`` (one of four), ``hrt_limit_package_slice`` (the two package loops)
     - the rail guard meets setup at global route and did not finish routing, the package slice is synthesized only
   * - ``hrt_actuator``
     - 1
     - ``hrt_actuator_search``, ``hrt_actuator_pstate_slice`` (the 32 P-state blocks)
     - synthesized only, the rest of the unit (22,277 cells) needs an RTL split
   * - ``hrt_allocator``
     - 1
     - ``hrt_allocator_divider_slice`` (the 4 dividers), ``hrt_allocator_search``, ``hrt_allocator_multiply`` (the bank and its operand select), ``hrt_allocator_demand``, ``hrt_allocator_collect``
     - the divider slice passes, the search, demand and collection blocks are synthesized only, the multiply block is not synthesized yet, and the sequence, the budget capture and the divider operand select stay in the unit top

The slice wrappers in ``syn/slices/`` instantiate the unit's own submodules
unchanged, with the unit's parameters and constant ties.

The units that still have logic above 40,000 cells outside any submodule need
an RTL split along functions they already have:

- actuator: a levels block (emergency, fast sources, grant application, slow
  level and available slots, 22,277 cells) beside the P-state blocks and the
  search,
- calibration: one datapath block per rail (about 11,800 cells each),
- thermal limiter: sensor capture and scan, and the core levels (35,578 cells
  together),
- ramp limiter: reclaim and slack, the grant passes and trim, and the
  boundary clamp (46,832 cells together), beside the blame,
- configuration: the shadow registers, the active and window copies, the
  field checks and the rail check (registers 51,415 and check 49,503 cells),
- limit controller: the per-rail sample path, and the package averages with
  stage L, beside the rail guards.

Gate-level checks
-----------------

``make gate-sim`` runs the directed test ``dir_gate_smoke`` (a droop, a
commit and one full interval sequence) on the synthesized netlist in
Verilator, with the flops modelled in ``dv/gate``. ``make gate-reset``
simulates the netlist in Icarus from unknown state through reset and checks
that every control output is known: every throttle, stretch and P-state
request, PREADY, PSLVERR and the interrupt. Both scripts simulate
combinational cells as assigns of their library gates
(``dv/gate/cell_assigns.py``) and run each step under a memory cap
(``GATE_MEMORY_GB``, 9 GB by default). ``gate-sim`` can verilate the large modules as
hierarchical blocks (``GATE_HIER_CELLS``).

On the earlier full netlist (865,541 cells) neither check had a result before
the assigns. Icarus ran out of a 10 GB memory cap while compiling, and
Verilator was stopped at 8.2 GB, still in its front end. On the 21,362-cell
rail guard netlist the assigns cut the Icarus compile from 273 to 193 MB and
the Verilator front end from 455 to 193 MB, which scales to about 7.9 GB and
7.5 GB for the full design. The rewrite has not been shown equivalent to the
cell models (a Yosys equivalence run proved 459 signals and refuted none
before its 900 s limit).

On the netlist of b74b410 (977,713 cells) ``make gate-reset
GATE_NETLIST=/tmp/physical_full_synth/results/asap7/hrt_pmc/base/1_2_yosys.v``
passes: every control output is known in each of the 64 cycles after the reset
release. The script rewrote 892,201 cells as assigns and kept 85,510 flops.

==========================  ==========  ============
Step                        Time        Peak memory
==========================  ==========  ============
Cell rewrite                24 s
Icarus compile              165 s       9,057 MB
Simulation                  165 s       3,071 MB
Whole target                355 s       9,057 MB
==========================  ==========  ============

The compile peaked 159 MB under the 9 GB cap, so the next growth of the
netlist needs a larger ``GATE_MEMORY_GB``. ``make gate-sim`` on the same
netlist has no result: its Verilator front end was still running at 6.7 GB
after 19 minutes when the run was stopped to free memory for the test runs.
That run used the gate-level test as it stood before it stopped reading the
actuator's target level from the netlist.
