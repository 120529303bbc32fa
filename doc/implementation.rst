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
Full design, chip ports         667 / 20            667 / -20           The cores, regulators and sensor bus use 30 percent of
                                                                        the period on their side and hold for 20 ps, so an
                                                                        output must hold 20 ps after the edge.
Unit run, every port            889 / 20            1,333 / -20         Each unit-to-unit or unit-to-pad path is split at 40
                                                                        percent of the period, and hold at 20 ps, measured from
                                                                        the clock pin of one of the unit's flops, which stands
                                                                        for the neighbouring flop on the same balanced tree.
``emergency_i``, ``rst_ni``     false path                              Two-flop synchronizer, and an asynchronous reset
                                                                        assertion. The release is not timed (below).
==============================  ==================  ==================  ======================================================

Hold at the chip outputs of the full design is repaired at synthesis against
these budgets, and the SDC is not changed for it (Output hold, below).
Register-to-register hold is repaired in layout after the clock tree.

The release of the synchronized reset is timed by no run of this flow.
``make synth`` runs without recovery and removal checks, because the reset
tree is not built there, the full design does not enter ``make pnr``, and in a
unit run ``rst_ni`` is the synchronizer output on a false path. The integrator
builds the tree from the second flop of ``hrt_reset_sync`` to the reset pins of
every flop (100,252 reset flops in the netlist of ``make synth`` on this
revision) and must time it. Its budget, from the launching
edge of that flop, is to arrive at each reset pin after the removal time and
before one period less the clock uncertainty and the recovery time, both
counted with the clock skew between the two flops. For the ASAP7 reset flop
(``DFFASRHQNx1``) the library gives a removal time of at most 107.1 ps at the
slow corner and 67.5 ps at the fast corner, and a recovery time of at most
46.1 ps and 31.7 ps, so at the slow corner the release must land between
about 107 ps and 2,126 ps after the edge. The interface promises that every
flop leaves reset in cycle 0, which holds only within that budget.

A unit's die is sized by ``syn/die_area.sh`` for its cells at 45 percent and
for its port count, with pins on M4 to M7, because a unit used to take the
whole configuration struct (3,881 bits when the layouts below were made,
4,037 bits before it was split into members). Each unit now takes only the
configuration members and fields it reads, and only the fields of the window
set that it reads (see the configuration struct in the interface). The port
bits below are counted by ``scripts/netlist_ports.sh`` on the design as Yosys
elaborates it with its hierarchy kept:

.. code-block:: none

   yosys -p "read_slang -DSYNTHESIS --keep-hierarchy -f rtl/hrt_pmc.f --top hrt_pmc; \
     hierarchy -check -top hrt_pmc; write_verilog -noattr -noexpr ports.v"
   scripts/netlist_ports.sh ports.v 'hrt_monitor$hrt_pmc.u_monitor'

The script takes the module name with or without the leading backslash of
Yosys, and skips the arguments of the functions that Yosys writes without
``-noexpr``, so both forms give the same count. The whole-struct figures were
counted on ed1e50d, the member figures on 18add6b.

==========================  ======================  ============================  ==========
Unit                        Whole configuration     Members, whole window set     Now
==========================  ======================  ============================  ==========
``hrt_droop_agent``         4,063                   130                           130
``hrt_activity_estimator``  not counted             9,455                         9,359
``hrt_ramp_limiter``        not counted             7,191                         6,127
``hrt_monitor``             9,440                   5,403                         4,435
==========================  ======================  ============================  ==========

The layout figures below were made with the whole struct on every unit unless
their row says otherwise. ``make pnr`` stops after synthesis above 40,000
cells. Hold is repaired with a 20 ps margin (``HOLD_SLACK_MARGIN``), because
slack repaired on the global-route parasitics moved by up to 11 ps once the
detailed routes were extracted (Droop agent hold, below).

``scripts/synth_report.sh`` times a synthesized netlist in both corners and
lists the cells and area of each kept module. It also groups the worst 3,000
WC setup endpoints by start and end point, with every bus and instance index
replaced by a star, and prints the cells of the worst path of each group and
the modules they lie in. ``scripts/pnr_report.sh`` checks a routed unit and
fails on a missing report or section, an unparsed line, an unrouted net, a
router DRC count above zero or a negative slack in either corner.

The statistics of a unit with no kept submodule hold one module and neither a
design hierarchy section nor a top-module line, so the report takes that one
module as the top (since d0c5512). A top module that only instantiates
submodules has no cell line and counts as zero cells of its own (since
36f0b9f). Any other statistics without a top module, and a missing timing
report, scene or path line, still fail the report. Runs on 721b043:

========================  ============  ======  =======  ========  =======  ========  =======  =========  ===========
Unit                      Kept modules  Cells   Area     WC setup  WC hold  BC setup  BC hold  Wall time  Peak memory
========================  ============  ======  =======  ========  =======  ========  =======  =========  ===========
``hrt_sequencer``         1             907     130.0    +667.8    -42.5    +759.7    -36.5    67 s       299 MB
``hrt_limit_sample``      1             1,980   256.8    +583.2    -48.9    +717.7    -40.0    51 s       290 MB
``hrt_estimator_scale``   2             7,752   959.6    +421.0    -36.7    +782.9    -34.3    173 s      321 MB
``hrt_calibration_rail``  1             19,817  2,494.5  +90.2     -17.4    +546.4    -26.1    394 s      382 MB
========================  ============  ======  =======  ========  =======  ========  =======  =========  ===========

Each row is one ``make synth UNIT=<unit> HRT_FLOW_CORES=2`` under
``/usr/bin/time -v``, and each report step ended with status 0. The scale
block keeps its divider (1,242 cells) as the one submodule, and its report
lists both modules and their tree.

Full design
-----------

``make synth HRT_FLOW_CORES=4`` on 2cbad58, whose RTL is the RTL of this
revision, ran for 50 min 56 s under ``/usr/bin/time -v``, output hold step
included, 6,449 MB at its peak, beside one layout and test runs. The netlist
meets setup at WC (+40.5 ps) and BC (+1,007.5 ps) with 1,164,069 cells and
147,665.6 um2 over 102,222 endpoints. The output hold step put 497 buffers on
169 of the 323 output bits and left output hold at +87.6 ps (WC) and +10.4 ps
(BC). The worst WC paths run from the sequencer's ``seq_o`` (t0) through the
window select of the droop blame into ``penalty_o`` (+40.5 ps, 8 endpoints),
as on 4c3f7d8, before the calibration step and the registered shifts of the
package averages. The figures below are of the earlier run on 8799348.

``make synth HRT_FLOW_CORES=4`` on commit 8799348 ran for 50 min under ``/usr/bin/time -v``, 5,645 MB at its
peak, beside up to two layouts and the test builds (work folder outside the
repository). It meets setup at both corners. That run ended with the report
of the synthesized netlist, because the output hold step below did not exist
yet, so the buffers and the output hold line come from ``make output-hold``
on the same netlist.

=================  ==============================================================
Figure             Value
=================  ==============================================================
Cells              1,158,376, and 497 output hold buffers
Area               146,982.1 um2, and 36.2 um2 of output hold buffers
WC setup           +143.1 ps, TNS 0
WC hold            -48.9 ps, TNS -29,830.8 ps, before clock tree and hold repair
BC setup           +1,007.5 ps, TNS 0
BC hold            -43.5 ps, TNS -215,582.5 ps, before clock tree and hold repair
Output hold        WC +90.7 ps, BC +11.4 ps over 323 output endpoints, against
                   the minimum output delay of -20 ps
Endpoints          101,767
=================  ==============================================================

Output hold
~~~~~~~~~~~

With ideal clocks and the 50 ps uncertainty a chip output must hold for 70 ps
after the clock edge, which the fast corner does not give on the synthesized
netlist. The full design does not enter ``make pnr``, where hold is repaired,
so ``make synth`` of the full design ends with ``make output-hold``
(``syn/syn.mk``). That target repairs the hold of the chip outputs alone and
then runs ``scripts/synth_report.sh`` on the result:

- ``syn/output_hold.tcl`` reads ``1_synth.odb`` and the product SDC with ideal
  clocks and without recovery and removal checks, as the report does.
- It cuts the hold check of every endpoint that is not a chip output with
  ``set_false_path -hold`` inside its own run. The SDC is not changed, and
  register-to-register hold is left to the layout after the clock tree.
- It marks every net except the output port nets as do-not-touch, so that
  each buffer is placed between the last driver and its port. Without this
  the resizer put 366 of its 497 buffers ahead of gates inside the units,
  where they cannot be carried back into the Yosys netlist.
- ``repair_timing -hold`` runs at both corners with a 10 ps margin
  (``HRT_OUTPUT_HOLD_MARGIN`` in ``syn/config.mk``).
- The step writes ``1_3_output_hold.odb`` beside the synthesis results and a
  list of the buffer chains, and ``syn/output_hold_netlist.py`` adds the
  chains to the top module of ``1_2_yosys.v`` as ``1_3_output_hold.v``. That
  netlist keeps the hierarchy and format of the Yosys netlist, and the
  gate-level targets read it by default (``GATE_NETLIST``).

The step fails if an output still misses hold, if the repair resized a cell
of the netlist, or if an inserted cell is not on a chain to a port.

The netlist is not placed, and the hold repair needs neither placement nor
parasitics. The resizer warns that no parasitics were estimated and falls
back to wire load models, which the ASAP7 libraries do not define, so it
times the netlist without wires, exactly as the report does. It chose
``BUFx2`` for every buffer, because the platform's ``DONT_USE_CELLS`` exclude
the ``HB`` hold cells with the other ``xp`` sizes.

We repair to 10 ps above the budget rather than to zero. The repair and the
report time the same netlist and agree to 0.1 ps, so the margin is not for
the report. It is kept for the layout of the chip, where the drivers ahead of
the chains will be sized for their real loads and a larger driver is faster
at BC. A repair to zero on the same netlist (a trial run of the script with
``HRT_OUTPUT_HOLD_MARGIN=0``) inserted 329 buffers and left the outputs at
BC +1.0 ps and WC +72.2 ps, so the margin costs 168 buffers.

``make output-hold HRT_FLOW_FULL=<work>`` on the netlist of 8799348, in a
copy of its work folder, ran for 8 min 45 s under ``/usr/bin/time -v``,
6,270 MB at its peak, beside the layouts. Its report gives these figures:

==============================  ============  ============
Figure                          Before        After
==============================  ============  ============
WC output hold                  +21.9 ps      +90.7 ps
BC output hold                  -25.8 ps      +11.4 ps
WC setup                        +143.1 ps     +143.1 ps
BC setup                        +1,007.5 ps   +1,007.5 ps
Cells in the database           1,158,376     1,158,873
Area in the database (um2)      147,016.5     147,052.7
==============================  ============  ============

The buffers sit on 168 of the 323 output bits (every bit of ``apb_rsp_o``,
133 bits of ``core_rsp_o`` and ``irq_o``), one to four ``BUFx2`` on each. The
worst internal hold slack is unchanged. The BC hold TNS of the report moves
from -215,582.5 ps to -212,748.4 ps, mostly because the output endpoints
(-2,834.4 ps before the repair) no longer add to it. The steps were also run
one at a time with the commands of the target, each under
``/usr/bin/time -v``, with the same chains and the same netlist:

===============================  ===========  ===========
Step                             Wall time    Peak memory
===============================  ===========  ===========
Hold repair (OpenROAD)           5 min 43 s   6,269 MB
Netlist patch                    9 s          17 MB
Report (``synth_report.sh``)     1 min 45 s   5,516 MB
===============================  ===========  ===========

A layout of this netlist must keep the chains. The floorplan step of the
flow removes buffers or, without ``REMOVE_ABC_BUFFERS``, runs a setup repair
with unbuffer and size-up moves, and either can undo the repair.

``make gate-reset HRT_FLOW_FULL=<work> GATE_MEMORY_GB=11`` on the repaired
netlist (``1_3_output_hold.v``) passes: every control output is known in each
of the 64 cycles after the reset release. The rewrite kept 101,362 flops
(100,138 of ``DFFASRHQNx1`` and 1,224 of ``DFFHQx4``) and wrote 1,057,509
cells as assigns in 14 s, the Icarus build took 80 s at 10,655 MB and the
simulation 105 s at 3,595 MB, 3 min 21 s in all.

``make gate-sim HRT_FLOW_FULL=<work> GATE_MEMORY_GB=16 JOBS=2`` on the
synthesized netlist before the output hold repair (``1_2_yosys.v``) passes
``dir_gate_smoke``, the first full netlist to finish the gate-level
build. With the flops as always blocks the Verilator front end took 1,168 s at
9,900 MB and wrote 679 C++ files, the compile at ``-O0`` with two jobs of
8,192 MB each took 692 s with its largest process at 5,630 MB, and the test
ran in 32 s, 31 min 52 s in all and 10.1 GB at the peak, with one layout
beside it.

Run on 2df73a0
~~~~~~~~~~~~~~

``make synth`` on commit 2df73a0, before the fill bands, ran for 1 h 34 min
at four cores, 5,339 MB at its peak, beside four layouts. It met setup at both
corners.

=================  ==============================================================
Figure             Value
=================  ==============================================================
Cells              1,092,131
Area               138,406.7 um2
WC setup           +37.2 ps, TNS 0 (62 endpoints in the worst group)
WC hold            -48.9 ps, TNS -31,147.3 ps, before clock tree and hold repair
BC setup           +1,026.6 ps, TNS 0
BC hold            -43.5 ps, TNS -190,865.0 ps, before clock tree and hold repair
Endpoints          94,909
=================  ==============================================================

The gate-level checks have not been run on this netlist.

A ``make synth`` of bb48231, the fill-band RTL before the boundary clamp took
the band reclaim level, ran at three cores beside the layouts and the test
builds of that change. The kernel stopped Yosys for lack of memory after
1 h 29 min at 5,255 MB, in the technology mapping of the last modules, when
``.ci/run`` started. It has no figure.

A ``make synth`` of 18add6b, the first commit with the member configuration,
started with two cores beside the layouts and test builds of that revision.
After 2 h 45 min, at 4.6 GB, Yosys was still mapping modules (106 mappings
done), and we stopped it so that ``.ci/run`` could be timed with more of the
machine free. It has no figure. The RTL after 18add6b changes port
connections (the window set by field), the two rail loop reset gains and one
term of the calibration skip, so a full run of the final RTL is still owed.

Synthesis at bbae4f2
~~~~~~~~~~~~~~~~~~~~

``make synth`` on the RTL of commit bbae4f2, which carries every unit split
listed under Units below, ran Yosys for 122 minutes at two cores, 4.9 GB at
its peak, on a machine shared with layouts and test builds (work folder
``/tmp/full_synth2``). It meets setup at both corners. The RTL changes made
after bbae4f2 for layout (actuator levels and search, ramp clamp, rail guard)
were not synthesized as a full design.

=================  ==============================================================
Figure             Value
=================  ==============================================================
Cells              1,020,467
Area               129,665.4 um2
WC setup           +86.0 ps, TNS 0
WC hold            -48.9 ps, TNS -31,874.3 ps, before clock tree and hold repair
BC setup           +1,006.1 ps, TNS 0
BC hold            -43.5 ps, TNS -189,878.0 ps, before clock tree and hold repair
Endpoints          91,280
=================  ==============================================================

Cells and area of each unit with its submodules, from the hierarchical
statistics of the same run. The top level holds 630 cells of its own, and the
unit wrappers of the actuator, calibration, configuration, limit controller and
thermal limiter hold none.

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
     - 22,333
     - 3,601.8
     - ``hrt_monitor_counters`` 17,715, ``hrt_monitor_log`` 3,711
   * - ``hrt_droop_agent``
     - 32
     - 35,725 (1,116 to 1,129 each)
     - 4,817.7
     - -
   * - ``hrt_thermal_limiter``
     - 1
     - 55,894
     - 7,336.2
     - ``hrt_thermal_levels`` 35,222, 8 x ``hrt_pi_loop`` 2,584
   * - ``hrt_calibration``
     - 1
     - 79,700
     - 9,999.3
     - 4 x ``hrt_calibration_rail`` 19,925
   * - ``hrt_actuator``
     - 1
     - 83,621
     - 9,727.3
     - ``hrt_actuator_levels`` 37,654, ``hrt_actuator_search`` 15,964, ``hrt_actuator_slots`` 12,051, 32 x ``hrt_actuator_pstate`` 561
   * - ``hrt_config``
     - 1
     - 88,276
     - 10,257.4
     - ``hrt_config_port`` 31,344, ``hrt_config_shadow`` 29,852, ``hrt_config_active`` 21,606, ``hrt_config_check`` 5,474
   * - ``hrt_allocator``
     - 1
     - 92,007
     - 11,756.5
     - 53,301 of its own, ``hrt_allocator_bank`` 20,345, ``hrt_allocator_search`` 13,021, 4 x ``hrt_divider`` 1,335
   * - ``hrt_ramp_limiter``
     - 1
     - 107,344
     - 13,062.5
     - ``hrt_ramp_clamp`` 37,003, ``hrt_ramp_reclaim`` 33,062, ``hrt_ramp_blame`` 22,950, ``hrt_ramp_grant`` 13,651, 678 of its own
   * - ``hrt_limit_controller``
     - 1
     - 137,850
     - 17,938.9
     - 4 x ``hrt_rail_guard`` 23,451 to 23,732 and their rail loops of 4,665, ``hrt_limit_package`` 5,907 and its 2 loops of 5,451, 4 x ``hrt_limit_sample`` 1,957
   * - ``hrt_activity_estimator``
     - 1
     - 316,198
     - 40,958.4
     - 8 x ``hrt_estimator_counters`` 16,133 to 16,222, 8 x ``hrt_estimator_mac`` 9,275, 8 x ``hrt_estimator_scale`` 7,557 to 7,711 with its divider, ``hrt_estimator_leakage`` 19,666, ``hrt_estimator_post`` 8,493

The worst WC setup group (+86.0 ps, 63 endpoints) starts at the sequencer's
stage outputs and runs through 2 cells of the sequencer and 23 of the ramp
blame block into its ``pending`` flags, 7 of the 25 cells being buffers of the
fanout. The next groups lie inside the ramp clamp (``charge_group`` into
``clamp_slack_sum`` at +291.2 ps, ``digit_term`` into ``clamp_level`` and
``raise_level_o`` at +304.0 ps), then the active configuration into the droop
agents' throttle flops (+308.4 ps). The P-state paths into the ramp limiter
that were worst at 39eb107 now start at registers. The estimator is 31.6% of
the area.

Synthesis at 39eb107
~~~~~~~~~~~~~~~~~~~~

``make synth`` on the RTL of commit 39eb107 ran Yosys for 113 minutes at four
cores, 4.5 GB at its peak, on a machine shared with other builds (work folder
``/tmp/full_synth``). This RTL carries the registered package loop targets,
the ramp blame sums, the allocator search weights and the rail guard's
guaranteed portion, and it meets WC setup in the full design. The unit splits
and timing fixes that came after it were not synthesized as a full design.

=================  ==============================================================
Figure             Value
=================  ==============================================================
Cells              977,793
Area               124,796.3 um2
WC setup           +185.8 ps, TNS 0
WC hold            -48.9 ps, TNS -31,665.8 ps, before clock tree and hold repair
BC setup           +1,027.9 ps, TNS 0
BC hold            -43.5 ps, TNS -179,482.0 ps, before clock tree and hold repair
Endpoints          89,507
=================  ==============================================================

Cells and area of each unit with its submodules, from the hierarchical
statistics of the same run:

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
     - 21,848
     - 3,546.4
     - ``hrt_monitor_counters`` 17,440, ``hrt_monitor_log`` 3,503
   * - ``hrt_droop_agent``
     - 32
     - 35,725 (1,116 to 1,129 each)
     - 4,818.0
     - -
   * - ``hrt_thermal_limiter``
     - 1
     - 55,839
     - 7,347.9
     - 8 x ``hrt_pi_loop`` 2,584
   * - ``hrt_actuator``
     - 1
     - 66,436
     - 7,907.6
     - 32 x ``hrt_actuator_pstate`` 564, ``hrt_actuator_search`` 15,340
   * - ``hrt_calibration``
     - 1
     - 78,950
     - 9,909.4
     - -
   * - ``hrt_ramp_limiter``
     - 1
     - 84,983
     - 10,486.8
     - ``hrt_ramp_blame`` 23,332
   * - ``hrt_allocator``
     - 1
     - 91,918
     - 11,794.4
     - ``hrt_allocator_bank`` 20,345, ``hrt_allocator_search`` 12,931, 4 x ``hrt_divider`` 1,335
   * - ``hrt_config``
     - 1
     - 92,192
     - 10,527.2
     - ``hrt_config_regs`` 51,482, ``hrt_config_check`` 5,523
   * - ``hrt_limit_controller``
     - 1
     - 137,392
     - 17,828.4
     - 4 x ``hrt_rail_guard`` 28,031 to 28,819, 2 x ``hrt_pi_loop`` 5,451
   * - ``hrt_activity_estimator``
     - 1
     - 311,616
     - 40,499.2
     - 8 x ``hrt_estimator_counters`` 16,050 to 16,111, 8 x ``hrt_estimator_mac`` 9,021, 8 x ``hrt_estimator_scale`` 7,439 to 7,619, ``hrt_estimator_leakage`` 19,666, ``hrt_estimator_post`` 8,493

The worst WC setup paths all pass. The worst group (+185.8 ps, 240 endpoints)
starts at the P-state registers of the actuator and runs through 7 cells of
the P-state block and 32 of the ramp limiter into ``slack_term``. The next are
the same start into ``clamp_slack`` (+191.0 ps), into the actuator's
``slow_level_o`` (+271.3 ps) and into ``room`` (+299.2 ps), and the window
interval into the monitor's core energy (+310.8 ps). The ramp limiter and
monitor changes after this run take these paths from registers.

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
``hrt_estimator_post``, demand rate (1a0c8d9)                11,526   1,312.2   +189.5    -21.6    +761.6    -26.6    ``make synth UNIT=hrt_estimator_post``
``hrt_estimator_leakage``, before                            19,359   2,277.5   -36.3     -39.3    +661.2    -35.4    ``make synth UNIT=hrt_estimator_leakage``
``hrt_estimator_leakage``, after                             19,375   2,284.7   +68.7     -39.3    +708.8    -35.4    ``make synth UNIT=hrt_estimator_leakage``
``hrt_estimator_mac``                                        8,980    1,015.4   +11.0     -48.9    +678.2    -40.0    ``make synth UNIT=hrt_estimator_mac``
``hrt_estimator_counters``                                   16,067   2,270.3   +226.4    -34.0    +772.3    -32.9    ``make synth UNIT=hrt_estimator_counters``
``hrt_estimator_scale``                                      7,415    916.3     +56.0     -24.5    +697.2    -29.7    ``make synth UNIT=hrt_estimator_scale``
``hrt_estimator_cluster_slice``                              32,636   4,220.7   +60.5     -48.9    +695.7    -40.0    ``make synth UNIT=hrt_estimator_cluster_slice``
``hrt_estimator_cluster_slice``, demand rate (1a0c8d9)       37,877   4,867.9   +183.1    -48.9    +762.1    -40.0    ``make synth UNIT=hrt_estimator_cluster_slice``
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
``hrt_limit_sample`` (bbae4f2)                               1,980    256.8     +583.2    -48.9    +717.7    -40.0    ``make synth UNIT=hrt_limit_sample``
``hrt_limit_package`` (bbae4f2)                              17,333   2,192.6   +95.7     -39.5    +651.1    -35.5    ``make synth UNIT=hrt_limit_package``
``hrt_calibration_rail`` (bbae4f2)                           19,817   2,494.5   +90.2     -17.4    +546.4    -26.1    ``make synth UNIT=hrt_calibration_rail``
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
``hrt_allocator_search`` (bbae4f2), unchanged,        12,790   1,700.1   +286.2              -48.9    +784.1    -40.0
ahead of its layout
``hrt_allocator_bank`` (bbae4f2), unchanged, ahead    20,459   2,601.2   +686.1              -48.9    +765.1    -40.0
of its layout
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
``hrt_monitor`` (e594340), estimate selected a slot   21,670   3,523.4   +404.0 (0)          -48.9    +775.7    -56.5
ahead and the interval registered
``hrt_estimator_cluster_slice`` (bbae4f2), MAC        33,202   4,286.5   +234.4 (0)          -48.9    +782.9    -40.0
difference, gain copy and tolerance shift registered
``hrt_rail_model`` (ad8e1bc), rail model split from   14,855   1,897.4   +339.5 (0)          -48.9    +731.8    -40.0
the guard, two-cycle look-ahead steps
``hrt_rail_rank`` (218f2e3), live excess in power,    11,754   1,476.1   +147.4 (0)          -48.9    +744.2    -40.0
forecast and sample excess
``hrt_rail_loop`` (218f2e3), rail loop split from     6,965    900.9     +388.8 (0)          -48.9    +784.3    -40.0
the guard
====================================================  =======  ========  ==================  =======  ========  =======

Empty cells were not reported by the run. Every figure is from
``make synth UNIT=<unit>``. The calibration unit (its estimate pairs now added
behind the port register, a9a107a) synthesized to 79,012 cells and
9,930.9 um2 on 94b89e7, but ``scripts/synth_report.sh`` stopped with "no top
module" on its statistics, which list no submodule, so its slack was not read
and that run counts as failed. The report reads such statistics since
d0c5512. The estimator counters were not synthesized after their change.

Monitor energy path and ramp limiter split
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The monitor missed WC setup by 152.1 ps from ``est_i`` through the 32-way
estimate select and the multiply by the interval into ``core_energy``. The
counters now register the estimate of the core in the next read slot and the
window set's interval, and the multiply starts from those flops. Both inputs
hold still from stage C to the next boundary, and a walk started by an abort
adds no energy, so the counters and the read latency are unchanged.

Runs of ``make synth UNIT=hrt_monitor`` and ``make synth
UNIT=hrt_ramp_limiter`` at 39eb107 gave the same figures as the rows of
e992ce9 and 94b89e7 above. The ramp limiter (84,574 cells with the blame)
missed by 533.2 ps on paths from ``cfg_i`` and ``seq_i`` into ``slack_term``,
``clamp_slack``, ``product_whole`` and ``room``. It is now split along its functions, with the
stage R sequence left in ``hrt_ramp_limiter``:

- ``hrt_ramp_reclaim``: the stage R usage, the cap decreases and the slack
  budget,
- ``hrt_ramp_grant``: room, pass 1, the pool, pass 2 and the trim,
- ``hrt_ramp_clamp``: the boundary clamp, the trip hold and the delivery,
- ``hrt_ramp_blame``, unchanged.

Each block is synthesized alone with every port on the unit budget, so each
registers what it takes from a port before a long path. The behaviour at the
unit's ports is cycle-exact, and the timing tables of the specification are
unchanged:

- The ramp headroom, step and rate scales are registered in the reclaim and
  clamp blocks, and the partition map and enables in the grant block. The
  active and window sets change only at a boundary, and neither stage R nor
  the clamp reads them within a cycle of one.
- Stage R registers its counts ahead of its own multipliers. The usage of the
  last group lands in the idle cycle before the caps step, so the raise stays
  at cycle 8 and the done at cycle 59.
- The stage R slack is charged one cycle after the caps step from the
  registered levels and P-states. The sum is first read in the pool step, 33
  cycles after the caps step.
- Room is taken from the slow and target levels alone, because a cap-limited
  core is never reclaimed.
- The clamp has its own multipliers, which were shared with stage R. Group 0
  is multiplied from ``issue_live_i`` in the ``pre_t0`` cycle, which leaves
  no time for a full multiplier after the port budget, so the clamp keeps a
  registered table of the 16 digit multiples of the active scale and adds
  five looked-up terms.
- Each clamp group is charged in the cycle after its clamp from registered
  levels, P-states and usage, and the last group goes straight into the total
  at t0 - 3, in time for the delivery.
- The reclaim and clamp blocks each register their own raise level, and the
  unit's ``raise_level_o`` is the higher of the two.

Figures of the split from ``make synth UNIT=<block>``:

=======================================================  =======  ========  ==================  =======  ========  =======
Block (commit)                                           Cells    Area      WC setup (TNS)      WC hold  BC setup  BC hold
=======================================================  =======  ========  ==================  =======  ========  =======
``hrt_ramp_reclaim`` (e594340)                           32,774   3,842.7   +434.0 (0)          -48.9    +784.2    -40.0
``hrt_ramp_grant`` (e594340)                             13,507   1,593.8   +441.4 (0)          -48.9    +663.3    -40.0
``hrt_ramp_clamp`` (e594340), digit terms added ahead    33,549   3,756.7   -220.1 (-6,776.4)   -48.9    +544.7    -40.0
of the product register
``hrt_ramp_clamp`` (d224125), terms registered and       35,412   4,118.8   +72.5 (0)           -48.9    +480.7    -40.0
added after the register
``hrt_ramp_clamp`` (bbae4f2), settings copied in the     35,830   4,172.9   +143.1 (0)          -48.9    +550.2    -40.0
existing register blocks
``hrt_ramp_clamp`` (b12ecb1), trim from copies of the    36,695   4,386.8   +220.8 (0)          -48.9    +552.3    -40.0
grants and prefixes
``hrt_ramp_reclaim`` (87d5cd4)                           32,415   3,800.3   +407.5 (0)          -48.9    +784.2    -40.0
``hrt_ramp_blame`` (87d5cd4)                             23,179   3,234.0   +190.3 (0)          -48.9    +650.6    -40.0
=======================================================  =======  ========  ==================  =======  ========  =======

At e594340 the clamp missed by 220.1 ps from ``issue_live_i`` through the
look-up and the five-term add into the product registers. Every other group
of the clamp had at least +109.9 ps. The looked-up terms are now registered
and added after the register (d224125).

After that change every block meets WC setup alone. The worst clamp path is
now ``prefix_i`` through the boundary trim and the slot multiply into
``grant_o`` (+72.5 ps). The whole unit after the split was queued for
synthesis but had not run when this revision closed, because the machine's
synthesis slots were taken, so it has no figures yet. The three blocks
(the clamp at d224125) and the blame (22,617 cells in the run at 39eb107) add
up to 104,310 cells before the unit's own sequence logic, against 84,574 for
the whole unit before the split. The growth comes from the clamp's own
multipliers and from the registered settings and staging in each block.

At bbae4f2, after 1a48682 moved the settings copy into the existing register
blocks, the same clamp path had +143.1 ps. It starts at a unit port, and the
cluster slice lost 72.6 ps on such paths between synthesis and global route,
so the ports were taken out of it ahead of a layout. Since b12ecb1 the boundary
trim at t0 - 2 reads copies of ``grant_i`` and ``prefix_i`` taken a cycle
earlier. Grants are delivered only when stage R ended before ``pre_t0``, and
no stage starts again before the boundary, so the copies equal the ports
whenever they are used, which ``a_held_grants_current`` checks in simulation.
``pstate_i`` is still read at t0 - 2. The worst clamp path is now inside the
block, from ``charge_group`` into ``clamp_slack_sum`` (+220.8 ps).

On 87d5cd4 the reclaim block's worst path runs from ``pstate_i`` into
``caps_level`` (+407.5 ps) and the blame's from ``seq_i`` into ``pending``
(+190.3 ps), so every ramp block meets WC setup alone with at least 190 ps.
On b12ecb1 ``make unit-ramp`` passes its 19 cases, and the ramp proof
(``formal/ramp/ramp.sby`` run alone with sby) passes by k-induction in 53 s.

Actuator and thermal limiter split
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both units are now laid out as slices made of their own submodules, and their
behaviour at the unit ports is unchanged. The actuator keeps the 32 P-state
blocks and the stage X search, and the rest is split in two:

- ``hrt_actuator_levels`` holds the emergency synchronizer, the fast sources,
  grant application and the slow level,
- ``hrt_actuator_slots`` holds the per-core window sums of available slots.

The thermal limiter keeps its eight hotspot loops and moves sensor capture,
the hotspot scan, the boundary latch, the core order and the core levels into
``hrt_thermal_levels``. The loop start and error are formed in the unit beside
the loops.

The first version of each actuator part, synthesized alone, showed a path
that the unit had kept inside one module. Three RTL changes followed:

- The P-state block decided a step up from the configuration and passed it to
  the level register as ``step_up_o``, a path from an input straight to an
  output of the slice. The decision is now the small block
  ``hrt_actuator_step``, which both the P-state block and the levels block
  instantiate, the levels block on the P-state blocks' registered run counts.
  An assertion in the unit checks that the two copies agree.
- In the levels block the search's target went through the 32-way select of
  the applying core, the grant floor and a fan-out to every core before it
  reached ``level_q``. Every core now has its own grant floor, and the raise and
  the sources are combined before the grant result rather than after it. The
  floors and the step copies added 11,580 cells, which pushed the levels block
  past the layout limit, so the available slots were moved out to their own
  block.
- The thermal loop start and error were first formed in the levels block from
  ``seq_i`` and the configuration, which gave that block paths from inputs to
  outputs as well. They moved to the unit before the block was synthesized.

``scripts/synth_report.sh`` stopped on the statistics of a slice wrapper, which
has no cells of its own. It now counts such a wrapper as zero cells, and the
report of the P-state slice at 46143cf was taken again from the same netlist.

Every figure below is from ``make synth UNIT=<part>`` on the commit given.

=====================================================  =======  =======  ==================  =======  ========  =======
Part (commit)                                          Cells    Area     WC setup (TNS)      WC hold  BC setup  BC hold
=====================================================  =======  =======  ==================  =======  ========  =======
``hrt_actuator_pstate_slice`` (46143cf), step up       18,831   2,176.5  -426.1 (-13,541.4)  -15.4    -231.4    -27.4
taken from the P-state blocks
``hrt_actuator_levels`` (46143cf), first split         33,215   3,940.4  -268.9 (-16,877.3)  -48.9    +536.8    -40.0
``hrt_actuator_levels`` (98f6200), grant floor per     44,795   5,175.2  +19.4               -48.9    +638.2    -40.0
core, slots still inside
``hrt_actuator_levels`` (6598e30), slots moved out     37,026   3,951.9  +2.6                -20.1    +649.1    -27.7
=====================================================  =======  =======  ==================  =======  ========  =======

The levels block fits a layout run, and it met WC setup by 2.6 ps at 6598e30
on paths from ``slot_pstate_i`` and the search targets through the grant
floors into ``level_q``, which carry the full 889 ps input budget. The
changes below give it margin.

The unit benches ``make unit-actuator``, ``make unit-thermal`` and
``make unit-limits`` pass on 6598e30, and ``formal/pstate/pstate.sby`` run
alone with sby passes with the step block inside the P-state block. The top-level tests of both units
(``closed_pstate``, ``closed_pstate_ack_grant``, ``closed_pstate_grant_after_up``,
``closed_pstate_up_levels``, ``dir_emergency_windows``, ``closed_wake_all``,
``closed_hotspot_escalation``, ``closed_virus_neighbor``, ``dir_watchdog`` and
``closed_thermal``) pass on 8557f7a, which is before the available slots moved
to their own block.

Stage X search margin
~~~~~~~~~~~~~~~~~~~~~

The first layout of the search, on 39eb107, missed WC setup on paths from
``start_i`` into ``s1_scaled_q`` and ``s1_budget_room_q``. The start cycle
picked core 0 with ``start_i`` itself, so the port drove the select of every
32-way input mux, with the dynamic multiply and the headroom subtracts behind
them. The placer spent about 330 ps buffering that fan-out.

``next_core_q`` is zero whenever the search is idle, because reset, an abort
and the last issue all leave it there, and a start while busy is already
excluded by an assertion. 8f8358c therefore selects the core with
``next_core_q`` alone, and a new assertion (``idle_core_a``) checks that it is
zero whenever the search is idle. The cycles of the interface specification
(Stage X) do not change. The worst path at synthesis is now ``pstate_i``
through the select and the multiply into ``s1_scaled_q``.

The demand rate added the product dyn_full x r (24 by 16 bits) and a step, so
stage X now ends 36 cycles after its start. With the product in the second
step and the P-state multiply still behind the 32-way select, 74810d2 met WC
setup by only +74.4 ps on that same ``pstate_i`` path (19,698 cells). 84c8f2d
therefore registers the selected figures as read and forms every product in
the second step from the registered dynamic figure and a small factor of the
P-state (D, D x m, 11 D, 13 D and dyn_full x r), so that no multiply follows
another and the remaining multiples need one add each. Both were measured
by ``make synth UNIT=hrt_actuator_search`` (slack in ps, area in um2).

=====================================  ======  =======  ========  =======  ========  =======
Commit                                 Cells   Area     WC setup  WC hold  BC setup  BC hold
=====================================  ======  =======  ========  =======  ========  =======
74810d2, product after the select      19,698  2,328.8  +74.4     -0.2     +708.3    -25.8
84c8f2d, products from registers       22,063  2,569.1  +687.8    -0.2     +784.1    -25.8
=====================================  ======  =======  ========  =======  ========  =======

The worst WC setup path of 84c8f2d is ``nonbudget_level_i`` through the level
pick into ``target_level_o``. Hold is repaired only in layout, as for every
unit, and neither version has been through ``make pnr``.

Actuator levels margin
~~~~~~~~~~~~~~~~~~~~~~

The specification fixes the cycle in which every source, grant and floor acts
on ``level_q``, so nothing could move behind a register. The paths into
``level_q`` were shortened instead:

- ffa3db6 converts the grant of the applying core, the pending grant of core 0
  and the compensating level of core 0 at all eight P-states from registers,
  and the slot P-state, a late input, only selects one of them. Before, the
  32-way select of ``slot_pstate_i`` fed the whole conversion and then the
  lowered level of every core.
- cf5abfc forms the source level as a tree of maxima rather than a chain. It
  also takes the lowered level of cores other than 0 from ``level_q``, because
  only core 0 can be granted at t0, which keeps the step-up decision off that
  path.
- 8114292 combines the sources with each candidate (held, lowered and floor)
  on its own, and the compare of the floor with the lowered level only
  selects. The floor and the sources, both late, now meet one compare each.

Mutant rows m31 and m35 follow their lines in ``rtl/hrt_actuator_levels.sv``.

Every figure in this table is from ``make synth UNIT=<part>`` on the commit
given. bbae4f2 is the base of these changes, and its levels block gives the
same figures as 6598e30.

=====================================================  =======  =======  ==================  =======  ========  =======
Part (commit)                                          Cells    Area     WC setup            WC hold  BC setup  BC hold
=====================================================  =======  =======  ==================  =======  ========  =======
``hrt_actuator_levels`` (bbae4f2)                      37,026   3,951.9  +2.6                -20.1    +649.1    -27.7
``hrt_actuator_levels`` (ffa3db6)                      39,146   4,199.3  +55.5               -20.1    +656.0    -27.7
``hrt_actuator_levels`` (cf5abfc)                      36,303   3,868.4  +74.6               -20.1    +657.8    -27.7
``hrt_actuator_levels`` (8114292)                      38,582   4,150.2  +172.0              -20.1    +651.7    -27.7
``hrt_actuator_search`` (8f8358c)                      15,909   1,897.8  +292.0              -41.1    +784.1    -36.0
``hrt_actuator_slots`` (bbae4f2)                       12,070   1,671.7  +716.8              -48.9    +784.1    -40.0
``hrt_actuator_pstate_slice`` (bbae4f2)                17,812   2,055.5  +352.9              -37.5    +606.5    -34.3
``hrt_thermal_levels`` (bbae4f2)                       36,057   4,610.3  +471.0              -48.9    +699.1    -40.0
``hrt_thermal_hotspot_slice`` (bbae4f2)                22,171   2,998.5  +536.7              -19.4    +695.0    -27.1
=====================================================  =======  =======  ==================  =======  ========  =======

The worst WC setup path of each part at its last commit is this:

- levels block, ``target_level_i`` through the floor of the same core into
  ``level_q`` (``target_pstate_i`` at +189.8 ps and ``fault_level_i`` at
  +208.5 ps follow),
- search, ``pstate_i`` through the 32-way select and the multiply into
  ``s1_scaled_q``,
- slots block, the ``avail_o`` registers to their ports,
- P-state slice, ``current_o`` of a P-state block through the slot P-state
  to ``slot_o``,
- thermal levels block, ``thermal_limit_i`` into ``over_q``,
- hotspot slice, a loop's ``state_q`` to ``busy_o``.

Every part is below 40,000 cells and meets WC setup by more than 170 ps at
synthesis, so none of the four parts without an RTL change needed one.

``make unit-actuator`` passes with all 11 cases on 8f8358c, ffa3db6, cf5abfc
and 8114292, and ``make lint`` and ``make elab`` pass on each. The top-level
tests ``closed_pstate``, ``closed_pstate_ack_grant``,
``closed_pstate_grant_after_up``, ``closed_pstate_up_levels``,
``dir_emergency_windows``, ``closed_wake_all``, ``closed_hotspot_order``,
``closed_droop_in_throttle``, ``closed_thermal``, ``closed_virus_neighbor`` and
``closed_load_step`` pass on seed 1 on 8114292 (``make top`` with
``COVERAGE=0``), and ``closed_pstate`` passes on ffa3db6 as well. The thermal
blocks, the slots block and the P-state slice have no RTL change here, so their
benches were not run again. No mutant row has been run after the moves.

Calibration and configuration split
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We split both units into blocks for layout. Each split only moves logic, so
the ports of both units behave exactly as before, cycle for cycle.

The calibration unit keeps the stage chain and ``done_o``. Each of its four
``hrt_calibration_rail`` blocks holds one rail's partial sums, prediction,
divider, load history and clamped update, together with the rail's gain,
offset and estimate registers. A rail block takes only the six calibration
fields of the configuration.

The configuration unit is now four blocks:

- ``hrt_config_port``, the APB4 slave with the address decode, the read map,
  the commit state and the locks,
- ``hrt_config_shadow``, the shadow set with its write decode and read words,
- ``hrt_config_active``, the active and window copies,
- ``hrt_config_check``, the sequential commit check, which is unchanged.

The reset values are formed by ``reset_config()`` in the package
``hrt_config_pkg``. ``hrt_config_regs`` passes them to the shadow and active
blocks as a parameter, and the layout slices of those blocks pass the same
set. The field checks and the rail check stay in one block, because the
sequential check is far below the layout limit.

``make synth UNIT=hrt_config`` on 22238fe gives the figures below, with the
sizes of the blocks from the hierarchical statistics of the same run. Its
report step printed the timing and the block sizes, and then stopped with "no
cells or area of hrt_config", because the unit's top module now holds no
cells. That step counts as failed. The report counts such a module as zero
cells since 36f0b9f, but ``hrt_config`` was not synthesized again.

=======================  =======  ========  ========  =======  ========  =======
Module                   Cells    Area      WC setup  WC hold  BC setup  BC hold
=======================  =======  ========  ========  =======  ========  =======
``hrt_config``           92,206   10,508.3  +560.1    -20.6    +779.1    -28.1
``hrt_config_port``      35,191   3,191.7
``hrt_config_shadow``    29,879   3,450.9
``hrt_config_active``    21,606   3,203.6
``hrt_config_check``     5,530    662.1
=======================  =======  ========  ========  =======  ========  =======

Every block is below 40,000 cells. The worst WC setup path is inside the
commit check, from ``step_q`` into ``low_q``. The blocks were not synthesized
alone, so their own port budgets have not been timed.

Synthesized alone on bbae4f2, where every port carries the unit budget, the
port and the check missed WC setup on paths that start at flops inside the
unit:

- The check's partition walk read ``shadow_i`` through the partition select
  into the shared multiplier (``low_q``, ``share_q`` and ``room_q``,
  -278.8 ps) and through each core's partition into the rail sum (-117.6 ps).
  Since d2e86cd the walk reads copies of the partition minimums (zero for a
  disabled partition), the core map and the nominal rail voltage, taken at
  the start. The shadow set is frozen from the COMMIT write until the result,
  so the copies are exact and the result stays 54 cycles after the write.
- The port had two paths from port to port, ``apb_req_i`` into
  ``commit_request_o`` (-155.1 ps) and ``t0_i`` into ``apply_o``
  (-89.7 ps). The unit budget leaves no time for such a path, so they also
  missed BC setup (-100.9 ps). Since bcc9049 the port takes the COMMIT bit
  in the setup cycle, which APB holds equal to the access cycle, and
  ``apply_o`` carries the accepted commit while ``hrt_config_active``
  applies it at t0 itself.

Both changes keep the commit timing at the unit's ports. Figures from
``make synth UNIT=<block>``:

=======================================================  =======  ========  ==================  =======  ========  =======
Block (commit)                                           Cells    Area      WC setup (TNS)      WC hold  BC setup  BC hold
=======================================================  =======  ========  ==================  =======  ========  =======
``hrt_config_check`` (bbae4f2)                           5,667    674.5     -278.8 (-6,857.6)   -18.4    +548.3    -25.8
``hrt_config_check`` (bcc9049), walk from copies         6,753    853.6     +334.7 (0)          -18.0    +784.2    -25.8
``hrt_config_port`` (bbae4f2)                            32,941   3,044.2   -155.1 (-244.8)     -20.6    -100.9    -35.9
``hrt_config_port`` (bcc9049), COMMIT bit and apply      31,711   2,934.5   +607.9 (0)          -19.8    +729.7    -27.1
=======================================================  =======  ========  ==================  =======  ========  =======

The check's worst path is now ``shadow_i`` into the reserve and minimum
compares of ``code_o`` (+334.7 ps), and the port's worst is ``word_q`` into
``shadow_write_o`` (+607.9 ps).

The shadow and active blocks are synthesized alone through
``hrt_config_shadow_slice`` and ``hrt_config_active_slice``, which take the
reset set from ``hrt_config_pkg`` and the word count of ``hrt_config``
(353). Both meet setup at both corners with a wide margin:

=====================================  ======  =======  ==============  =======  ========  =======  ===========================================
Slice (commit)                         Cells   Area     WC setup (TNS)  WC hold  BC setup  BC hold  Make target
=====================================  ======  =======  ==============  =======  ========  =======  ===========================================
``hrt_config_shadow_slice`` (5d6d8e8)  29,879  3,452.3  +672.1 (0)      -3.5     +764.2    -23.5    ``make synth UNIT=hrt_config_shadow_slice``
``hrt_config_active_slice`` (5d6d8e8)  22,056  3,376.4  +705.0 (0)      -19.4    +778.4    -27.1    ``make synth UNIT=hrt_config_active_slice``
=====================================  ======  =======  ==============  =======  ========  =======  ===========================================

In the shadow slice the worst 3,000 WC setup endpoints are the read words,
each one inverter after a shadow flop, and the write decode from
``index_i`` into the shadow flops has more slack than that. In the active
slice they are the ``active_o`` ports straight from their flops. Each run
took 5 to 7 minutes at two cores (``HRT_FLOW_CORES=2``) on the shared
machine, no flow step logged more than 442 MB at its peak, and each report
step ended with status 0.
Of the 4,037 shadow flops in the netlist, 548 reset to one, which equals the
number of ones in ``reset_config()`` as Yosys evaluates the package alone.

Neither slice has been laid out. Their dies will be set by their pins rather
than their cells, because the shadow slice has 15,381 port bits (11,296 of
them the read words) and the active slice 9,158. ``syn/die_area.sh`` on these
netlists gives dies of 266.76 um and 159.84 um, against about 88 um for the
cells alone at 45 percent.

The move of the reset set into the package changes no value. On its RTL
(99b385f) ``make unit-config`` passes its 21 cases, ``make unit-rail_guard``
its 12, and ``make lint`` and ``make elab`` pass. The commit proof
(``formal/commit/commit.sby`` run alone with sby) passes by k-induction at
depth 2 in 217 s, and its simulation bench passes with 4,485 commits, 105 of
them applied. The top-level tests ``dir_reset_values``, ``dir_reg_rw``,
``dir_commit``, ``dir_commit_deferral`` and ``closed_rail_reset_values`` pass
on seed 1 from one build (``make top-build``, then ``scripts/run_top.sh`` for
each test). No mutant row was run, and the unit benches and top-level tests
not named here were not run on this RTL.

On bcc9049 ``make unit-config`` passes its 21 cases, the commit proof
(``formal/commit/commit.sby`` run alone with sby) passes by k-induction at
depth 2 in 916 s, and ``make lint`` and ``make elab`` pass. The top-level
tests ``dir_emergency_windows``, ``closed_wake_all``,
``closed_pstate_ack_grant``, ``closed_pstate_grant_after_up``,
``closed_partition_delete``, ``closed_droop_in_throttle``,
``dir_reset_values``, ``dir_reg_rw``, ``dir_pslverr``, ``dir_commit``,
``dir_commit_random``, ``dir_commit_deferral`` and ``closed_rail_min_commit``
pass on seed 1 from one build of bcc9049 (``make top-build COVERAGE=0``, then
``scripts/run_top.sh`` for each test). They cover the clamp change as well.
The mutant rows m08 and m09 moved with their lines in the check, and
``scripts/mutants_run.py`` with ``-i m06 -i m08 -i m09`` on the same RTL
kills all three with ``make unit-config``.

``make synth UNIT=hrt_calibration`` after the split, on the calibration RTL
of fdbfafd, gave 79,991 cells and 10,055.4 um2 with WC setup +173.7 ps, WC
hold -36.7 ps, BC setup +521.4 ps and BC hold -34.3 ps. Each rail block is
about 20,000 cells (20,021 for rail 3). The unit before the split and the rail
block alone were not synthesized on this revision, so the rail block's own
port budgets have not been timed.

Both splits pass their benches unchanged: ``make unit-estimator`` with its
four calibration cases on fdbfafd, and ``make unit-config`` with 21 cases on
22238fe. On 22238fe the commit proof (``formal/commit``, as ``make formal``
runs it) still passes by k-induction at depth 2, and its simulation bench
passes with 4,485 commits, 105 of them applied.
On the same RTL the top-level tests ``dir_reset_values``, ``dir_reg_rw``,
``dir_pslverr``, ``dir_commit``, ``dir_commit_random``, ``dir_commit_deferral``,
``closed_interval_commit``, ``closed_calibration`` and
``closed_rail_min_commit`` pass on seed 1 (``make top``). The mutant rows that moved
(m15, m16 and m36) have not been run on the new files.

An allocator split for layout was built and taken out again. It moved the
demand lanes and bounds (``hrt_allocator_demand``, 17,452 cells, WC setup
+309.7 ps), the bank with its operand select (``hrt_allocator_multiply``,
31,271 cells, +441.2 ps) and the result collection (``hrt_allocator_collect``,
28,924 cells, +495.8 ps) into submodules, each measured with ``make synth
UNIT=<block>``, and ``make unit-allocator`` passed unchanged. With its bindings
moved to the new blocks, the allocator proof did not finish in 3,600 s, once
alone and once in ``.ci/run``, against 828 s before, so the split waits until
the proof is decided on it.

The split was rebuilt on bbae4f2 and the proof run on it again. The split
adds no register and moves no cut point. The proof stalls in its induction
step on the regrouping of the partition budget sums into the core total. The
same lemma is in the proof on main, which took 3,203 s alone at a load
average near 20. The runs and their times are in the formal section of
the verification notes (Allocator proof on the layout split). The split was
not merged, so the demand, multiply and collection blocks were not
synthesized or laid out again.

Limit controller and calibration rail blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We synthesized ``hrt_limit_sample``, ``hrt_limit_package`` and
``hrt_calibration_rail`` alone on bbae4f2 (rows above). Each block is its own
top with its default parameters, which are the ones its unit uses, so none of
them needs a slice wrapper.

- The sample path registers every port on arrival, and its worst path is the
  port register to ``sample_o`` (+583.2 ps).
- In the package block the worst paths start at configuration and rail ports.
  ``pl1_shift_i`` goes through the average update into ``pl1_state_q``
  (+95.7 ps, 26 cells), and ``rail_budget_i`` goes through the four-term add
  into ``rail_sum_q`` (+99.9 ps). The PL2 average follows at +119.0 ps.
- In the calibration rail block ``cal_offset_max_i`` goes through the offset
  clamp into ``offset_o`` (+90.2 ps, 23 cells). The next group, the estimate
  pairs behind the port, has +275.9 ps.

Every block meets WC setup by more than 60 ps, and we took all three to
layout without an RTL change.

Layout
------

The runs down to the allocator divider slice were measured on RTL older than
b74b410 with two cores. The estimator cluster slice ran on main at 39eb107
with three cores (``HRT_FLOW_CORES=3``).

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
   * - ``make pnr UNIT=hrt_estimator_cluster_slice`` (39eb107)
     - 32,636 after synthesis, 41,281 after global route
     - 4,798.0 after global route
     - WC -12.1 / -12.7 at global route
     - +10.0 / 0 at global route
     - 6,587 after the first detailed routing pass
     -
     - 6,575 s to the stop
     - 9,764 MB in detailed routing
     - not finished, fails WC setup at global route, router stopped by the kernel
   * - ``make pnr UNIT=hrt_actuator_search`` (39eb107), first attempt
     - 15,406 after synthesis
     -
     - WC -24.5 / -66.5 at detailed placement, -1.0 / -1.0 after the clock tree repair, -21.7 / -33.6 on 3 endpoints after the repair at global route
     - +10.0 / 0 after the hold repair at global route
     -
     -
     - 74 min to the stop
     - 746 MB to the clock tree
     - not finished, fails WC setup at global route (``start_i`` into ``s1_scaled_q``), stopped in the antenna repair
   * - ``make pnr UNIT=hrt_actuator_search`` (8f8358c), second attempt
     - 15,909 after synthesis
     -
     - WC +113.0 / 0 at detailed placement, +91.1 / 0 after the clock tree, +62.4 / 0 at global route
     - +10.0 / 0 at global route (worst at BC)
     - 0 antenna violations at global route
     -
     - 51 min to the end of global route
     - 5,327 MB in detailed routing
     - not finished, in the second pass of detailed routing when this revision closed (3,975 violations after the first pass)
   * - ``make pnr UNIT=hrt_actuator_levels`` (8114292)
     - 38,582 after synthesis
     -
     -
     -
     -
     -
     -
     -
     - not started, waiting for a layout slot when this revision closed
   * - ``make pnr UNIT=hrt_estimator_cluster_slice`` (bbae4f2 and later), second attempt
     - 33,202 after synthesis
     - 4,286.5 after synthesis
     - WC +234.4 / 0 at synthesis
     -
     -
     -
     -
     -
     - not started, waiting for memory behind other layouts when these notes were written
   * - ``make pnr UNIT=hrt_ramp_grant`` (bcc9049)
     -
     -
     -
     -
     -
     -
     -
     -
     - not started, queued behind the cluster slice
   * - ``make pnr UNIT=hrt_config_check`` (bcc9049)
     - 6,753 after synthesis
     - 853.6 after synthesis
     - WC +334.7 / 0 at synthesis
     -
     -
     -
     -
     -
     - not started, queued behind the grant block
   * - ``make pnr UNIT=hrt_ramp_clamp`` (bcc9049)
     - 36,695 after synthesis (b12ecb1)
     - 4,386.8 after synthesis
     - WC +220.8 / 0 at synthesis
     -
     -
     -
     -
     -
     - not started, queued behind the check block
   * - ``make pnr UNIT=hrt_monitor``, second attempt (bbae4f2)
     - 21,670 after synthesis
     -
     - WC +130.6 / 0 at detailed placement, +104.5 / 0 after clock tree repair (``reg_req_i`` through the log read into ``u_log/dropped_o``)
     -
     -
     -
     - 8,344 s of finished stages, still in the clock tree step
     - 818 MB to the clock tree
     - not finished, meets WC setup after the clock tree
   * - ``make pnr UNIT=hrt_rail_guard`` (bbae4f2, guaranteed portion registered)
     - 27,766 after synthesis
     -
     - WC +82.5 / 0 at detailed placement, +31.5 / 0 after the clock tree, +2.8 / 0 at global route (``activity_i`` into ``activity_sum_q``)
     - +10.1 / 0 at global route
     -
     -
     - 6,996 s to global route
     - 1,001 MB to global route
     - not finished, in detailed routing
   * - ``make pnr UNIT=hrt_limit_package`` (bbae4f2)
     - 17,333 after synthesis
     -
     - WC +19.8 / 0 at detailed placement, +3.3 / 0 after the clock tree, +0.5 / 0 at global route (``pl1_shift_i`` through the average update into ``pl1_state_q``)
     - +10.5 / 0 at global route
     - 3,441 after the first pass of detailed routing
     -
     - 4,899 s to the stop
     - 5,316 MB in detailed routing
     - not finished, router stopped by the kernel in its second pass when the machine ran out of memory
   * - ``make pnr UNIT=hrt_limit_sample`` (bbae4f2)
     - 2,637
     - 305.2
     - +537.8 / 0, +706.0 / 0
     - +59.6 / 0, +6.7 / 0
     - 0
     - 0
     - 1,489 s
     - 1,572 MB
     - pass
   * - ``make pnr UNIT=hrt_calibration_rail`` (376657f, the same RTL as bbae4f2)
     - 19,817 after synthesis
     -
     -
     -
     -
     -
     - 65 min to the stop, at a load average near 30
     -
     - not finished, stopped in global placement to give the machine to the test builds
   * - ``make pnr UNIT=hrt_actuator_slots`` (376657f, unchanged since bbae4f2), 10 ps hold margin
     - 16,805
     - 2,010.7
     - +422.7 / 0, +731.3 / 0
     - +48.9 / 0, +3.6 / 0
     - 0
     - 0
     - 4,243 s of stages (2:33:49 under ``time -v``, beside two other layouts and test builds)
     - 3,946 MB
     - pass
   * - ``make pnr UNIT=hrt_allocator_search`` (376657f, unchanged since bbae4f2), 10 ps hold margin
     - 15,647
     - 1,906.0
     - +98.3 / 0, +742.2 / 0
     - +51.5 / 0, +3.7 / 0
     - 0
     - 0
     - 4,218 s of stages (2:11:24 under ``time -v``, beside two other layouts and test builds)
     - 4,115 MB
     - pass
   * - ``make pnr UNIT=hrt_droop_agent`` (RTL of 721b043), fourth attempt (20 ps hold margin, 23e788a)
     - 1,669
     - 193.7
     - +295.4 / 0, +717.3 / 0
     - +74.2 / 0, +8.8 / 0
     - 0
     - 0
     - 5,220 s (5,341 s under ``/usr/bin/time -v``)
     - 1,952 MB (1,999 MB under ``/usr/bin/time -v``)
     - pass

Droop agent hold
~~~~~~~~~~~~~~~~

The flow repairs hold twice, after the clock tree on placement parasitics and
at global route on the global-route estimate, each time up to
``HOLD_SLACK_MARGIN``. Nothing repairs hold after detailed routing, and the
final report times the design on the extracted parasitics. The third attempt
(10 ps margin) therefore ended at -0.2 ps on ``primed_q[1]``, an endpoint the
repair aims to leave at 10 ps or more.

The path is the two-flop shift of ``primed_q``. The launch flop is an x1 flop
whose QN drives three loads, its hold buffer among them, so its output edge
is most of the data delay. We timed the path of the fourth attempt at BC on
the database after the clock tree, after global route (with the routing
guides) and after extraction:

=================================  ===========  ===========  ==========
Figure                             Clock tree   Global       Extracted
                                                route
=================================  ===========  ===========  ==========
QN net capacitance                 7.32 fF      7.12 fF      4.31 fF
QN slew                            55.5 ps      54.9 ps      38.1 ps
Clock to QN                        61.2 ps      60.0 ps      51.6 ps
Hold buffer                        21.5 ps      21.0 ps      19.0 ps
Data delay from the clock pin      87.9 ps      86.4 ps      75.2 ps
Hold slack                         +25.8 ps     +24.8 ps     +13.2 ps
=================================  ===========  ===========  ==========

The skew between the two clock pins changed by less than 1 ps, so the 11 ps
lost is the data path, on a net whose estimated capacitance was 65 percent
above its extracted one. The RTL holds nothing to change here, because the
path is a plain flop-to-flop shift, so the margin is now 20 ps
(``syn/config.mk``). The worst BC hold endpoint of the fourth attempt is
``history_q[3]`` at +8.8 ps, another shift of the same kind.

The margin applies to every unit. On the droop agent the clock tree repair
inserted 304 hold buffers for 117 endpoints and the global route repair 2
more, and the routed unit has 98 cells (6 percent) and 7.2 um2 more than the
third attempt, with no loss of setup slack. A unit with more port-fed or
shift-register flops should pay in proportion, about one more buffer for each
hold-critical endpoint, and its repair step will run longer. The other units
have not been laid out with the new margin. The fourth attempt took
three times as long as the third, because the load average stayed near 30.

The cluster slice missed WC setup at placement on three paths that start at
slice ports with the 889 ps unit budget:

- the walk index through the 64-way count select and the offset subtract into
  ``u_mac/diff0`` (-66.4 ps before the setup repair after the clock tree),
- the gain into the factor multiplies (``u_scale/factor_high``),
- the tolerance shift through the variable shift and subtract into
  ``u_scale/threshold``.

The repairs brought the slice to +1.8 ps after the clock tree and +1.1 ps at
global route, but after the hold repair (100 buffers) and the incremental
global route that follow, the threshold path was at -12.1 ps. The cause is in the RTL, so the flow setup was not changed. In the
estimator the walk index and the gain come from its own registers, but the
tolerance shift is a configuration port. We moved each path behind a register
without changing the latency of stage E:

- 788d70b registers the selected count and the offset in stage 0 of the MAC
  and subtracts them in stage 1, ahead of the feature multiply,
- 788d70b copies the gain into the scale block during the test steps, after
  the start that loads it,
- fffe529 samples the tolerance shift at start together with the slots. The
  active configuration only changes at a boundary, and stage E starts one
  cycle after it.

The kernel stopped the router for lack of memory 2 minutes into its second
pass, when the machine was shared with the full synthesis and the other
builds. The run had waited for 10 GB of free memory before it started, and
the router alone reached 9,764 MB.

``make unit-estimator`` passes on both commits. The cluster slice has not been
synthesized or laid out on them.

``make pnr UNIT=hrt_actuator_search`` on 39eb107 waited for a machine slot
for the whole cluster run, and it was withdrawn unstarted. It ran later, as
the first attempt in the table. Its floorplan report shows WC setup at
+56.2 ps and the -25.8 ps at ``done_o`` there is hold before the clock tree.
Setup failed from placement on, on paths from ``start_i`` through the fan-out
to the 32-way input selects (see Stage X search margin).

The second attempt, on 8f8358c, meets WC setup and hold at every stage up to
global route. At global route the worst setup path is ``pstate_i`` through the
32-way select and the multiply into ``s1_scaled_q`` (+62.4 ps), and the
antenna check finds no violation. The allocator search,
allocator bank and P-state slice were not laid out.

The allocator search and bank were synthesized again on bbae4f2 ahead of
their layout (``make synth UNIT=hrt_allocator_search`` and
``UNIT=hrt_allocator_bank``, the rows in the table of the units after the
timing fixes). Both meet WC setup by a clear margin, +286.2 ps and +686.1 ps.
``make pnr UNIT=hrt_allocator_search`` on bbae4f2 then waited for its 6 GB
in the machine's memory ledger for more than 70 minutes and had not started
when these notes were written, and the bank layout was withdrawn unstarted
so that the search would take the first free slot. Neither block has a
layout figure yet.

Runs on the member configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once each unit took only its configuration members, we started six layouts
with ``make pnr UNIT=<block> HRT_FLOW_CORES=2``, each from a clone of its
commit under ``/usr/bin/time -v``, beside the full synthesis, test builds and
finally ``.ci/run``. None reached a routed result:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after synthesis
     - Furthest figure
     - Wall time, peak memory
     - Result
   * - ``hrt_allocator_bank`` (18add6b)
     - 20,459
     - WC setup +395.1 ps at global route, 1,130 violations at 80% of the
       first detailed-routing pass
     - 1:38:20, 5,746 MB
     - stopped by the kernel for lack of memory in detailed routing
   * - ``hrt_thermal_hotspot_slice`` (18add6b)
     - 22,171
     - WC setup +458.5 ps at global route, 2,393 violations at 80% of the
       first detailed-routing pass
     - 2:00:37, 6,728 MB
     - stopped by the kernel for lack of memory in detailed routing, when
       ``.ci/run`` started its builds
   * - ``hrt_calibration_rail`` (18add6b)
     - 19,817
     - WC setup +15.9 ps at global route (``cal_offset_max_i`` into
       ``offset_o``), 1,172 violations at 70% of the first detailed-routing
       pass
     - 1:19 to the stop, 5.0 GB resident when stopped
     - stopped to keep memory for ``.ci/run``
   * - ``hrt_monitor``, third attempt (9b149e2)
     - 21,764
     - no setup violation after the clock tree; hold repair with the 20 ps
       margin found 2,236 endpoints up to 60.4 ps short of the margin
       (``u_counters/stretch_part``, ``u_log``), inserted 5,239 buffers and
       stopped at the repair's buffer limit 20.4 ps short
     - 37:22, 722 MB
     - failed in the clock tree step (``RSZ-0060``)
   * - ``hrt_actuator_pstate_slice`` (9b149e2)
     - 17,455 (bbae4f2)
     - in the first detailed-routing pass
     - not measured
     - stopped to keep memory for ``.ci/run``
   * - ``hrt_config_active_slice`` (9b149e2)
     - 22,056
     - in detailed placement
     - not measured
     - stopped to keep memory for ``.ci/run``

Three of these were stopped by us or by the kernel for memory, so they do
not count as attempts at their block. The monitor failed on its hold repair.
Its hold endpoints are counters and log registers loaded from unit inputs,
and with the margin raised from 10 to 20 ps for the droop agent the repair
needs more buffers than the flow allows. Either a margin per unit or a
higher buffer limit in the flow's hold repair would be the next step, and
neither was tried.

Runs on the fill-band revision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fill bands change the estimator, the stage X search, the slot count, the
ramp reclaim, grant and clamp and the configuration blocks. The blocks below
are not touched by that change, and their RTL is the same on 99e76e2 and on
the commits named. Each row is one ``make pnr UNIT=<block> HRT_FLOW_CORES=2``
from a clone of its commit under ``/usr/bin/time -v``, with up to three
layouts, a full synthesis and the test builds of the change on the machine.
Every row that passes was checked by ``scripts/pnr_report.sh``.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (um2)
     - Setup WNS, WC and BC
     - Hold WNS, WC and BC
     - DRC
     - Unrouted nets
     - Wall time
     - Peak memory
     - Result
   * - ``hrt_limit_package`` (99e76e2)
     - 20,182
     - 2,402.0
     - +27.0, +629.5
     - +70.6, +13.1
     - 0
     - 0
     - 2,088 s of stages (35:34 under ``time -v``)
     - 5,525 MB
     - pass
   * - ``hrt_calibration_rail`` (99e76e2)
     - 19,817 after synthesis
     -
     -
     -
     -
     -
     - 24:21 to the stop
     - 6,078 MB
     - stopped by the kernel for lack of memory in detailed routing
   * - ``hrt_calibration_rail`` (c9941b1)
     - 23,061
     - 2,739.1
     - +28.9, +701.2
     - +70.2, +12.5
     - 0
     - 0
     - 1,945 s of stages (33:14)
     - 6,010 MB
     - pass
   * - ``hrt_rail_loop`` (c9941b1)
     - 8,565
     - 1,016.2
     - +282.5, +725.2
     - +81.4, +13.8
     - 0
     - 0
     - 784 s of stages (13:46)
     - 2,661 MB
     - pass
   * - ``hrt_rail_model`` (bb48231)
     - 17,585
     - 2,101.6
     - +107.2, +723.1
     - +72.6, +12.6
     - 0
     - 0
     - 3,564 s of stages (1:00:13)
     - 4,868 MB
     - pass
   * - ``hrt_rail_rank`` (195a7a8)
     - 13,789
     - 1,625.1
     - +54.4, +718.6
     - +74.5, +14.6
     - 0
     - 0
     - 1,203 s of stages (21:27)
     - 4,059 MB
     - pass
   * - ``hrt_monitor`` (99e76e2), fifth attempt
     - 21,764 after synthesis
     - repaired hold after the clock tree with the 40 percent buffer limit
     -
     -
     - 4,187 violations at 40% of the first optimization pass
     -
     - 43:08 to the stop
     - 8,043 MB
     - stopped by the kernel for lack of memory in detailed routing, while a
       top-level test build ran
   * - ``hrt_monitor`` (3abb00b), sixth attempt
     - 30,841
     - 4,236.1
     - +44.4, +697.2
     - +69.1, +4.1
     - 0
     - 0
     - 6,875 s of stages (1:56:00)
     - 8,294 MB
     - pass

The monitor passes on its sixth attempt, with the hold repair's buffer limit
of 40 percent (``syn/hold_repair.tcl``). Its BC hold slack is the smallest of
the passing blocks (+4.1 ps), and 7,611 timing repair buffers sit among its
30,841 cells, against 21,764 cells after synthesis.

The two runs stopped by the kernel do not count as attempts at their block.
After them a small script raised the kernel's out-of-memory score of every
compiler and Verilator process on the machine, so that a test build, not a
layout, is the first to be stopped.

The synthesis of the blocks the change touches was run alone on the change
(``make synth UNIT=<block> HRT_FLOW_CORES=1``). Two of them are now above the
layout limit of 40,000 cells:

==================================  =======  =======  ========  ========  ==================
Block                               Cells    Area     WC setup  BC setup  Before the change
==================================  =======  =======  ========  ========  ==================
``hrt_estimator_cluster_slice``     41,308   5,345.8  +232.6    +775.0    37,877 cells
``hrt_estimator_post``              19,148   2,220.5  +42.8     +697.7    11,526 cells
``hrt_actuator_search``             21,936   2,558.4  +499.2    +784.1    21,902 cells
``hrt_actuator_slots``              12,118   1,664.0  +716.8    +784.1    12,051 cells
``hrt_ramp_reclaim``                35,015   4,129.6  +246.3    +784.2    32,415 cells
``hrt_ramp_grant``                  13,507   1,593.8  +441.4    +663.3    unchanged
``hrt_config_check``                6,634    840.4    +351.7    +784.4    6,753 cells
``hrt_allocator_reduced_slice``     38,241   4,904.8  +480.2    +790.7    new
==================================  =======  =======  ========  ========  ==================

The cluster slice holds the counters (16,133 cells before the change), the
MAC and the scale block with its two dividers (13,165 cells), so it is
laid out as the counters and a MAC and scale slice (Runs on the estimator
slices, below). The reclaim block first
grew to 41,750 cells with a band compare per level and core in one cycle,
and the band floor now comes from a table in the usage step, 8 cores a
cycle. The allocator slice is the whole allocator at 8 cores, 4 partitions
and 2 rails with the full 20-bit power (``syn/slices/hrt_allocator_reduced_slice.sv``),
the only smaller size its lane structure accepts, because each divider lane
serves two partitions, the multiplier lanes carry the partition jobs and the
demand combine has four rail inputs. Apart from the post block (below),
none of these blocks was laid out on the change.

Runs on the repair revision
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The repairs of the drop count, the partition stretch counters and the droop
charge counts change the monitor and the droop blame, and the blame had never
been laid out. The commit check and the grant block were not touched and had
no routed result, and neither had the P-state slice. Each row is one ``make pnr UNIT=<block> HRT_FLOW_CORES=2``
under ``/usr/bin/time -v`` from a clone of the commit named, with up to two
other layouts, the full synthesis and test builds on the machine, and each was
checked by ``scripts/pnr_report.sh``. Every one passed on its first run with
the 20 ps hold margin and the 40 percent buffer limit of the hold repair.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after synthesis
     - Cells
     - Area (um2)
     - Setup WNS, WC and BC
     - Hold WNS, WC and BC
     - DRC
     - Unrouted nets
     - Wall time
     - Peak memory
     - Result
   * - ``hrt_config_check`` (779a00e)
     - 6,875
     - 9,282
     - 1,060.9
     - +243.7, +736.4
     - +85.0, +18.2
     - 0
     - 0
     - 1,379 s of stages (23:44)
     - 2,796 MB
     - pass
   * - ``hrt_ramp_grant`` (779a00e)
     - 13,507
     - 16,990
     - 1,849.6
     - +294.7, +706.3
     - +72.5, +14.1
     - 0
     - 0
     - 2,948 s of stages (49:59)
     - 4,905 MB
     - pass
   * - ``hrt_monitor`` (cd61335), seventh attempt
     - 23,340
     - 32,580
     - 4,420.4
     - +105.9, +723.6
     - +70.3, +11.3
     - 0
     - 0
     - 3,827 s of stages (1:04:48)
     - 8,342 MB
     - pass
   * - ``hrt_actuator_pstate_slice`` (0d5a038)
     - 17,812
     - 21,071
     - 2,294.1
     - +344.6, +611.9
     - +67.1, +14.9
     - 0
     - 0
     - 1,866 s of stages (31:54)
     - 5,411 MB
     - pass
   * - ``hrt_ramp_blame`` (a51b656)
     - 23,812
     - 31,396
     - 3,876.4
     - +319.6, +687.9
     - +73.7, +11.6
     - 0
     - 0
     - 2,438 s of stages (41:26)
     - 7,968 MB
     - pass

``make pnr UNIT=hrt_config_active_slice HRT_FLOW_CORES=2`` on e17ac14, its
first attempt, failed in the clock tree step after 10:58 at 926 MB. The hold
repair with the 20 ps margin found 10,213 endpoints with hold violations,
inserted 15,549 buffers (25.4 percent) and stopped at the repair's buffer
limit (``RSZ-0060``) with the worst endpoint, ``active_o[2872]``, at
-11.6 ps, 31.6 ps short of the margin. The slice drives the active and window
sets, 5,121 output bits, each of which needs the 20 ps output hold. The cause
and the second attempt are given below.

The RTL of the monitor and of the blame in these runs is the RTL of this
revision. The monitor's smallest slack is now BC hold at +11.3 ps, against
+4.1 ps before the partition stretch sums were registered from the ports.

Runs on 3a3cef7
~~~~~~~~~~~~~~~

These runs cover the blocks that had no routed result on the RTL of 3a3cef7,
which is the RTL of every block below. Each row is one ``make pnr
UNIT=<block> HRT_FLOW_CORES=2`` under ``/usr/bin/time -v``, with its work
folder under ``/tmp``, beside one other of these layouts, other layouts and
test builds. The commit named is the commit of the flow scripts, and each run
that reached a routed design was checked by ``scripts/pnr_report.sh``, with
no failure.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after synthesis
     - Cells
     - Area (um2)
     - Setup WNS, WC and BC
     - Hold WNS, WC and BC
     - DRC
     - Unrouted nets
     - Wall time
     - Peak memory
     - Result
   * - ``hrt_actuator_slots`` (3a3cef7)
     - 12,118
     - 18,472
     - 2,122.2
     - +455.4, +723.8
     - +71.3, +12.7
     - 0
     - 0
     - 1,768 s of stages (30:14)
     - 4,502 MB
     - pass
   * - ``hrt_actuator_search`` (3a3cef7)
     - 21,936
     - 28,353
     - 3,057.6
     - +174.6, +715.5
     - +62.1, +13.4
     - 0
     - 0
     - 3,770 s of stages (1:03:52)
     - 9,611 MB
     - pass
   * - ``hrt_config_active_slice`` (30b7839), second attempt
     - 22,072
     -
     - 5,767 at global route
     - WC +117.7 at global route
     - repaired to +20.0 at global route
     - 4,098 violations at 90% of the first detailed-routing pass
     -
     - 1:26:34 to the stop
     - 16,071 MB
     - stopped from outside the run (SIGTERM) in detailed routing, while the
       machine had no free memory, so it does not count as an attempt
   * - ``hrt_allocator_bank`` (6ef4c22)
     - 20,459
     - 24,708
     - 2,905.2
     - +452.5, +708.7
     - +72.9, +11.9
     - 0
     - 0
     - 1,644 s of stages (28:08)
     - 6,138 MB
     - pass
   * - ``hrt_thermal_hotspot_slice`` (6ef4c22)
     - 22,171
     -
     - 3,417 at global route
     - WC +458.4 at global route
     - repaired to +20.1 at global route
     - 2,393 violations at 90% of the first detailed-routing pass
     -
     - 23:40 to the stop
     - 6,750 MB
     - stopped by the kernel for lack of memory in detailed routing, so it
       does not count as an attempt

The active slice failed its first attempt because of the way its outputs are
held. A unit's outputs are held against the clock pin of the first flop of its
netlist, the reference pin of ``syn/constraint.sdc``, which in the active
slice is the flop of ``active_o[0]``. In the first attempt the clock tree
reached that pin at 280.0 ps at BC and the flop of ``active_o[2872]`` at
241.5 ps. With the 50 ps uncertainty and the -20 ps output delay, that output
started at -42.7 ps and needed 62.7 ps of delay to reach the margin, and
nearly every one of the 5,121 outputs was short in the same way.

We took the cause from the clock tree log of the first attempt and from an
OpenROAD session that repeated that step on its ``3_place.odb``:

- The repair makes one pass over the failing endpoints and puts at most one
  buffer on each driver of an endpoint's path. An output path has three
  drivers (the flop, the inverter after its QN and the port buffer), and three
  BUFx2 added 31.1 ps at BC, so ``active_o[2872]`` stayed at -11.6 ps while
  the pass went on to the other endpoints.
- The pass used up the 40 percent limit (15,549 buffers) after about 5,180 of
  the 10,213 endpoints.
- A higher limit alone does not close it. With 100 percent the same pass ends
  with 26,822 buffers and 3,216 endpoints below the margin, the worst at
  -11.3 ps.

The platform keeps the ASAP7 hold buffers (``HB1xp67`` to ``HB4xp67``) out of
every step, with every other ``xp`` cell. ``HRT_HOLD_CELLS`` in
``syn/config.mk`` now names cells that a unit's hold repair may use, and
``syn/hold_repair.tcl`` releases them for the repair alone. Only the active
slice sets it, so every other unit keeps the platform's cells and the
40 percent limit. The clock tree step of the second attempt inserted 12,160
buffers (27.8 percent of the area) and left no endpoint below zero and 13
below the margin. The global-route repair then found 577 endpoints below the
margin and closed them with 578 buffers.

The slice still has no routed result. Its detailed routing reached
16,071 MB at 90 percent of the first pass, 0.73 MB per cell after synthesis,
where the first pass of the search needed 0.40. Both dies are set by their
pins, and the active slice has 9,166 port bits on a 159.84 um die. A rerun
needs about 17 GB free for its detailed routing and about 90 minutes, and it
was not started again.

The other blocks without a routed result were not started, because each of
them needs more time or memory than was left beside the runs above: the ramp
reclaim (35,015 cells after synthesis) and clamp (38,199), the thermal levels
block (36,057), the configuration shadow slice (29,879, with 15,381 port
bits) and port (35,191), the actuator levels block (38,582) and the reduced
allocator (38,241). The hotspot slice was not started again after the kernel
stopped it. The estimator blocks are laid out apart from these runs.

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
     - passes with the 20 ps hold margin (fourth attempt), BC hold +8.8 ps
   * - ``hrt_sequencer``
     - 1
     - whole
     - pass
   * - ``hrt_activity_estimator``
     - 1
     - ``hrt_estimator_post``, ``hrt_estimator_leakage``, ``hrt_estimator_counter_slice`` and ``hrt_estimator_mac_slice`` (one cluster of eight, together the cluster slice of 41,308 cells, above the layout limit)
     - the counter slice and the MAC and scale slice pass (a306c82), the leakage block passes (older RTL, unchanged since), the post block passes on aec044a (+284.9 ps) after it failed WC setup on a306c82 (-30.1 ps, ``leak_i`` into ``estimate2``)
   * - ``hrt_monitor``
     - 1
     - whole
     - passes on the repair revision (cd61335), WC setup +105.9 ps, BC hold +11.3 ps
   * - ``hrt_limit_controller``
     - 1
     - ``hrt_rail_model``, ``hrt_rail_rank`` and ``hrt_rail_loop`` (the rail guard, one of four), ``hrt_limit_sample`` (one of four), ``hrt_limit_package`` (package averages and stage L)
     - the sample path, ``hrt_limit_package`` (3a74a01), ``hrt_rail_model`` (bb48231) and ``hrt_rail_loop`` (c9941b1) and ``hrt_rail_rank`` (195a7a8) pass
   * - ``hrt_actuator``
     - 1
     - ``hrt_actuator_levels``, ``hrt_actuator_slots``, ``hrt_actuator_search``, ``hrt_actuator_pstate_slice`` (the 32 P-state blocks)
     - the P-state slice passes (0d5a038), the slots block and the search pass (3a3cef7), and the levels block, which meets WC setup by 172.0 ps at synthesis, has not been laid out
   * - ``hrt_thermal_limiter``
     - 1
     - ``hrt_thermal_levels``, ``hrt_thermal_hotspot_slice`` (the 8 hotspot loops)
     - both pass, the hotspot slice on 41866a8 (RTL of 6ef4c22, +500.2 ps) and the levels block on 9d67d63 (+288.9 ps)
   * - ``hrt_allocator``
     - 1
     - ``hrt_allocator_divider_slice`` (the 4 dividers), ``hrt_allocator_search``, ``hrt_allocator_bank``
     - the divider slice and the search pass (376657f), the bank passes (6ef4c22), and the whole allocator at 8 cores, 4 partitions and 2 rails (``hrt_allocator_reduced_slice``, 38,241 cells, WC +480.2 ps at synthesis) has not been laid out
   * - ``hrt_calibration``
     - 1
     - ``hrt_calibration_rail`` (one of four)
     - the rail block passes (2cbad58), the stage chain and ``done_o`` stay in the unit
   * - ``hrt_config``
     - 1
     - ``hrt_config_port``, ``hrt_config_shadow_slice``, ``hrt_config_active_slice``, ``hrt_config_check``
     - the check passes (779a00e). The active slice failed its first layout in the hold repair (e17ac14, buffer limit reached with -11.6 ps), and its second, with the ASAP7 hold buffers, was stopped in detailed routing at 16,071 MB (30b7839), so it has no routed result. Every other block is below 40,000 cells (port 35,191) and synthesized only, the unit itself holds only the connections. Alone, the port (bcc9049) and the shadow and active slices (5d6d8e8) meet WC setup at synthesis and have not been laid out
   * - ``hrt_ramp_limiter``
     - 1
     - ``hrt_ramp_reclaim``, ``hrt_ramp_grant``, ``hrt_ramp_clamp``, ``hrt_ramp_blame``
     - the grant block (779a00e), the blame (4c3f7d8) and the reclaim block (d546185) pass. The clamp block (38,199 cells) is under 40,000 cells and meets WC setup alone on the fill-band RTL, and has not been laid out

The slice wrappers in ``syn/slices/`` instantiate the unit's own submodules
unchanged, with the unit's parameters and constant ties.

The allocator keeps 53,085 cells outside its submodules at full size, so it
is laid out whole at the reduced size of ``hrt_allocator_reduced_slice`` and
timed at full size by the full synthesis.

The limit controller has been split along these lines into
``hrt_limit_sample`` (one per rail) and ``hrt_limit_package`` beside the rail
guards, so its wrapper holds no logic of its own. ``hrt_limit_package`` contains
the two package loops of ``hrt_limit_package_slice``.

Runs on the estimator slices
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cluster slice is above the layout limit on the fill-band RTL, so one
cluster is laid out as two slices, each a wrapper in ``syn/slices/`` around
the unit's own blocks:

- ``hrt_estimator_counter_slice`` holds ``hrt_estimator_counters``.
- ``hrt_estimator_mac_slice`` holds ``hrt_estimator_scale``, with the widths
  the unit passes (26, 9 and 7), and ``hrt_estimator_mac``.

The window counts (1,152 bits) and issued counts that pass from the counters
to the MAC and the scale block are slice ports here. Both ends therefore
carry the unit port budget, although in the unit they run from flop to flop.
The post block is its own top with the unit's parameters.

Each block was synthesized with ``make synth UNIT=<block> HRT_FLOW_CORES=1``
on a306c82. Each run took 51 to 91 s and at most 418 MB under
``/usr/bin/time -v``, and every report step ended with status 0.

=================================  ======  =======  ========  =======  ========  =======
Block                              Cells   Area     WC setup  WC hold  BC setup  BC hold
=================================  ======  =======  ========  =======  ========  =======
``hrt_estimator_counter_slice``    16,067  2,270.3  +226.4    -34.0    +772.3    -32.9
``hrt_estimator_mac_slice``        25,125  3,063.4  +232.6    -48.9    +775.6    -40.0
``hrt_estimator_post``             19,148  2,220.5  +42.8     -21.6    +697.7    -26.6
=================================  ======  =======  ========  =======  ========  =======

The counter slice has the cells of the counters synthesized alone, and its
worst path is ``blame_weight_i`` through the weighted activity sum into
``activity_o``. The MAC slice holds the MAC (9,406 cells), the scale block
(13,235) and its two dividers (1,242 each). Its worst path is ``bias_i``
through the accumulator add into ``u_mac/acc5`` (+232.6 ps), and the next is
``avail_i`` into ``u_scale/triple`` (+285.3 ps). The post block gives the
figures of the fill-band row above, with ``leak_i`` into ``estimate2`` as its
worst path.

Each layout is one ``make pnr UNIT=<block> HRT_FLOW_CORES=2`` under
``/usr/bin/time -v`` in the work folder of its synthesis, started when the
machine had at least 4 GB more free memory than the run was expected to
need, with one or two layouts of other blocks and test builds beside it.
Every row was checked by ``scripts/pnr_report.sh``.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after synthesis
     - Cells
     - Area (um2)
     - Setup WNS, WC and BC
     - Hold WNS, WC and BC
     - DRC
     - Unrouted nets
     - Wall time
     - Peak memory
     - Result
   * - ``hrt_estimator_counter_slice`` (a306c82)
     - 16,067
     - 26,103
     - 2,997.8
     - +93.4, +721.3
     - +73.3, +8.6
     - 0
     - 0
     - 1,870 s of stages (31:19)
     - 6,310 MB
     - pass
   * - ``hrt_estimator_mac_slice`` (a306c82)
     - 25,125
     - 31,479
     - 3,528.7
     - +98.7, +707.0
     - +66.6, +12.7
     - 0
     - 0
     - 2,725 s of stages (44:53)
     - 7,546 MB
     - pass
   * - ``hrt_estimator_post`` (852ba38, RTL of a306c82)
     - 19,148
     - 23,917
     - 2,576.7
     - -30.1, +673.8
     - +73.7, +15.1
     - 0
     - 0
     - 1,824 s of stages (30:05)
     - 5,965 MB
     - fail, WC setup (TNS -555.7 ps)

The counter slice drives 1,336 output bits, and each of them must hold
20 ps past the edge. The clock tree step repaired 3,412 hold endpoints with
6,393 buffers and the global route step 20 more with 19, within the 40
percent buffer limit. The routed slice has 10,036 cells more than its
netlist, and its smallest slack is BC hold at the ``issue_live_o`` ports
(+8.6 ps). The worst WC setup path is ``events_i`` through the weighted
activity sum into ``activity_o``. WC setup slack was +117.5 ps after
detailed placement, +83.1 ps after the clock tree and +62.0 ps at global
route, and +93.4 ps on the extracted routes.

The detailed router peaked at 0.39 MB per cell after synthesis, or 0.24 MB
per routed cell, because the port and hold buffers grow the slice by 62
percent.

The MAC slice has 327 output bits, and its hold repair inserted 901
buffers for 1,693 endpoints after the clock tree and 24 at global route. Its
worst WC setup path is ``bias_i`` through the
accumulator add into ``u_mac/acc5``, as at synthesis, with +165.3 ps after
detailed placement, +97.9 ps after the clock tree, +63.0 ps at global route
and +98.7 ps on the extracted routes. Its smallest hold slack is inside the
scale block, ``slot_high`` into ``slot_factor_o`` at BC (+12.7 ps). The
router peaked at 0.30 MB per cell after synthesis.

The post block fails WC setup on its first run on the fill-band RTL. The
path is ``leak_i`` through the cluster select (``tag1.cluster``), the add of
``dyn_power1`` and the saturation into ``estimate2``. It had +42.8 ps at
synthesis, -42.0 ps after detailed placement, -26.5 ps after the clock tree,
-61.6 ps at global route and -30.1 ps on the extracted routes. The path
starts at a port with the 889 ps input budget, but in the unit ``leak_i`` is
driven by the ``leak_o`` flops of the leakage block.

Runs on aec044a
~~~~~~~~~~~~~~~

The post block now selects the cluster's leakage in stage 1 (``leak1``) and
its calibrated leakage in stage 4 (``leak_cal4``), a stage ahead of the adds,
so both cluster muxes end in a flop. The figures reach the pipeline 5 and
more cycles after they settle, and assertions check that neither has moved
since it was taken, so the results are those of the earlier pipeline. With only
the first of the two selects moved, ``make synth UNIT=hrt_estimator_post``
on 4580e22 gave WC setup +2.1 ps on ``leak_cal_i`` into ``demand_full5``,
which is why the second was moved as well. On aec044a the block has 19,206
cells and 2,236.5 um2 after synthesis, with WC setup +715.6 ps on its output
ports and BC setup +783.6 ps.

The thermal hotspot slice was run again on the same commit, where its RTL
is that of 6ef4c22. Each row is one ``make synth UNIT=<block>
HRT_FLOW_CORES=1`` (hotspot slice 2) and ``make pnr UNIT=<block>
HRT_FLOW_CORES=2`` under ``/usr/bin/time -v``, with the two layouts and a
top-level test build beside each other, and each routed design was checked
by ``scripts/pnr_report.sh`` with no failure.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after synthesis
     - Cells
     - Area (um2)
     - Setup WNS, WC and BC
     - Hold WNS, WC and BC
     - DRC
     - Unrouted nets
     - Wall time
     - Peak memory
     - Result
   * - ``hrt_estimator_post`` (aec044a), second attempt
     - 19,206
     - 24,196
     - 2,609.4
     - +284.9, +732.0
     - +71.4, +15.0
     - 0
     - 0
     - 2,731 s of stages (45:26)
     - 6,101 MB
     - pass
   * - ``hrt_thermal_hotspot_slice`` (41866a8, RTL of 6ef4c22)
     - 22,171
     - 27,642
     - 3,385.9
     - +500.2, +704.1
     - +64.9, +12.6
     - 0
     - 0
     - 2,957 s of stages (49:03)
     - 7,386 MB
     - pass

``make pnr UNIT=hrt_thermal_levels HRT_FLOW_CORES=2`` ran on 9d67d63, whose
thermal RTL is that of aec044a, after ``make synth UNIT=hrt_thermal_levels
HRT_FLOW_CORES=2`` (36,057 cells, 4,610.3 um2, WC setup +471.0 ps). It ran
beside the post block's layout for part of its time, the full synthesis and
test builds. The routed block has 45,235 cells and 5,282.9 um2, WC setup
+288.9 ps and BC setup +647.5 ps, hold +71.8 ps at WC and +8.8 ps at BC, and
chip-output hold +92.3 ps and +9.5 ps over 251 endpoints, with no DRC
violation and no unrouted net. ``scripts/pnr_report.sh`` passed. It took
1:27:48 of wall clock (the report's sum of stage times gives 1,230 s) and
11,677 MB at its peak in detailed routing, 0.32 MB per cell after synthesis.

The chip-output hold of the post block is +106.0 ps at WC and +15.0 ps at BC
over its 94 output endpoints, and that of the hotspot slice +119.7 ps and
+18.3 ps over 72. The hotspot slice's detailed router peaked at 0.33 MB per
cell after synthesis, so its earlier stop at 6,750 MB came from the machine's
other runs, not from the slice.

Runs on 4c3f7d8
~~~~~~~~~~~~~~~

The droop blame now judges the count of a t0 cycle against the window of the
new interval, from a second window sum registered beside the first, and the
package loops skip their integral update when the short-window average has
moved by more than a sixteenth of the target since the last stage L. Both
blocks were laid out again from 4c3f7d8, the first commit with both changes.
The ramp reclaim block, which neither change touches, was laid out from
d546185, whose reclaim RTL is that of 4c3f7d8. Each row is one ``make pnr
UNIT=<block> HRT_FLOW_CORES=2`` under ``/usr/bin/time -v``, beside the other
layouts, the full synthesis and the test builds of the change, and each
routed design was checked by ``scripts/pnr_report.sh`` with no failure.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after synthesis
     - Cells
     - Area (um2)
     - Setup WNS, WC and BC
     - Hold WNS, WC and BC
     - DRC
     - Unrouted nets
     - Wall time
     - Peak memory
     - Result
   * - ``hrt_limit_package`` (4c3f7d8)
     - 17,374
     - 20,503
     - 2,442.9
     - +14.3, +630.3
     - +77.3, +13.0
     - 0
     - 0
     - 4,114 s of stages (1:09:39)
     - 5,780 MB
     - pass
   * - ``hrt_ramp_reclaim`` (d546185)
     - 35,015
     - 39,179
     - 4,433.9
     - +97.8, +721.8
     - +69.9, +10.0
     - 0
     - 0
     - 9,048 s of stages
     - 9,906 MB
     - pass
   * - ``hrt_ramp_blame`` (4c3f7d8)
     - 24,804
     - 32,444
     - 4,017.4
     - +57.6, +670.9
     - +79.8, +6.9
     - 0
     - 0
     - 5,114 s of stages (1:26:23)
     - 8,398 MB
     - pass

The reclaim run's own ``make`` was stopped by the kernel for lack of memory
while its router ran (the router itself, at 9.9 GB, went on and wrote its
result after 2:01:39). A second ``make pnr`` with the same arguments found
every earlier step up to date and ran the fill and report steps, so its
figures come from one routed database. Its detailed router needed 0.28 MB per
cell after synthesis.

The chip-output hold of the package block is +116.8 ps at WC and +15.8 ps at
BC over its 103 output endpoints, that of the blame +108.4 ps and +12.9 ps over
168, and that of the reclaim block +103.7 ps and +13.8 ps over 138. The
blame's worst path at synthesis now runs from ``seq_i.t0`` through the select
of the two window sums into ``penalty_o`` and the history (+250.1 ps at
``make synth UNIT=hrt_ramp_blame``, against +566.0 ps from ``activity_i``
before the change). The package block's WC setup margin fell from +27.0 ps
(99e76e2) to +14.3 ps. Its worst path at synthesis runs from a shift input
into a package average, and the two new flags have about 890 ps of slack there.

Runs on 2cbad58
~~~~~~~~~~~~~~~

The calibration rail now gives the move of its prediction (``step_o``), the
package trims take its sum, and the package averages register their shifts.
The package block was laid out from 3a74a01, whose package RTL (the block,
its two ``hrt_pi_loop`` instances and the limit controller) is that of
2cbad58; 2cbad58 moves only the forming of the step in the calibration rail
one cycle later. The calibration rail was laid out from 2cbad58. Each row is
one ``make pnr UNIT=<block> HRT_FLOW_CORES=2`` under ``/usr/bin/time -v``,
beside the other layout, the full synthesis and test runs, and each routed
design was checked by ``scripts/pnr_report.sh`` with no failure.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after synthesis
     - Cells
     - Area (um2)
     - Setup WNS, WC and BC
     - Hold WNS, WC and BC
     - DRC
     - Unrouted nets
     - Wall time
     - Peak memory
     - Result
   * - ``hrt_limit_package`` (3a74a01)
     - 18,470
     - 21,470
     - 2,565.1
     - +48.9, +605.8
     - +76.0, +13.9
     - 0
     - 0
     - 1,513 s of stages (25:57)
     - 5,991 MB
     - pass
   * - ``hrt_calibration_rail`` (2cbad58)
     - 20,617
     - 24,050
     - 2,852.8
     - +27.2, +669.1
     - +79.6, +13.7
     - 0
     - 0
     - 1,543 s of stages (26:22)
     - 6,479 MB
     - pass

The chip-output hold of the package block is +116.6 ps at WC and +17.1 ps at
BC over its 103 output endpoints, and that of the calibration rail +103.3 ps
and +13.7 ps over 78.

A first layout of the calibration rail on 3a74a01 failed WC setup by
-414.4 ps, from ``cal_offset_max_i`` through the offset clamp and the
subtraction of the step into ``step_o``. The step is now formed in the cycle
after the commit from registered offsets. A layout of the package block on an
earlier candidate RTL, before the shifts were registered, failed WC setup by
-48.5 ps from ``pl2_shift_i`` into ``pl2_state_q``, the path that had +14.3 ps
on 4c3f7d8. No ECO scripts were used.

The other users of ``hrt_pi_loop`` (the rail loop and the hotspot loops)
instantiate it without the feedforward, where the new shift input is tied to
zero. ``make synth UNIT=hrt_rail_loop`` gives 6,965 cells and 900.9 um2 on
2cbad58 and on fd11e54 alike. ``make synth UNIT=hrt_thermal_hotspot_slice``
gives 22,171 cells on both, with 2,996.9 um2 on 2cbad58 against 2,998.5 um2 on
fd11e54. Neither block was laid out again.

Gate-level checks
-----------------

``make gate-sim`` runs one top-level test on the synthesized netlist in
Verilator, by default ``dir_gate_smoke`` (a droop, a commit and one full
interval sequence). ``make gate-reset`` simulates the netlist in Icarus from
unknown state through reset and checks that every control output is known in
each of the 64 cycles after the release: every throttle, stretch and P-state
request, PREADY, PSLVERR and the interrupt. Both read ``GATE_NETLIST``, run
outside CI and run every step under a virtual memory cap
(``GATE_MEMORY_GB``, 9 GB by default).

``make gate-reset GATE_MEMORY_GB=11`` on the output-hold netlist of 2cbad58
passed: all control outputs were known in each of the 64 cycles after the
release. It rewrote 1,062,747 cells and kept 101,817 flops (100,593 reset
flops), built in 94 s at 10,701 MB and ran in 113 s at 3,610 MB, alone on the
machine. ``make gate-sim`` was not run on that netlist.

The same check on the output-hold netlist of 4c3f7d8
passed: all control outputs were known in each of the 64 cycles after the
release. It rewrote 1,058,860 cells and kept 101,476 flops (100,252 reset
flops), built in 164 s at 10,667 MB and ran in 260 s at 3,597 MB, beside the
mutant runs of a ``.ci/run``. ``make gate-sim`` was not run on that netlist.

Cell models
~~~~~~~~~~~

Both scripts write every combinational cell as assigns of the gates in its
ASAP7 model (``dv/gate/cell_assigns.py``), because neither Icarus nor
Verilator finished an earlier full netlist with one instance per cell.
Icarus keeps the flops as instances of the library flops, with their UDP
tables and timing checks.

Verilator cannot read UDP tables, and it inlines flop instances far too
slowly (see below). For Verilator the rewrite therefore writes every flop as
the always block of its behavioural model in ``dv/gate/asap7_flops.v``
(``--always-flops``). Each flop becomes a reg named after the instance (for
example ``\cluster_gain[112]$_DFFE_PN0P_.QN``), the always block of the
model with the pins replaced by their nets, and an assign of the reg to the
output net. Without the option the rewrite is the same as before, byte for
byte on the rail guard.

Equivalence of the rewrite
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-equiv`` runs four proofs, two on samples of the cells and two on
one netlist, or on one unit of it named by ``GATE_TOP``. Yosys builds a miter
of the cell models against the rewrite, and the SRAM macro is a black box
whose pins become ports on both sides.

- ``cells``: every combinational cell of the four libraries once (169 cells,
  171 outputs), with the flops as black boxes. ABC proves the combinational
  miter constant (``iprove``).
- ``flops``: every flop of ``dv/gate/asap7_flops.v`` once, as instances of
  the behavioural models against their always blocks.
- ``netlist``: the netlist with the flops as black boxes on both sides, as
  Icarus reads it.
- ``netlist_flops``: the netlist with the behavioural flops against the
  rewrite that Verilator reads.

In the two sequential proofs both sides go through the same conversion of
asynchronous set and reset (``async2sync``), and ABC proves the miter from
the all-zero state with register correspondence (``dprove``). All four
proofs are two-valued. That the assigns keep the X behaviour of the gate
primitives rests on their shared four-state tables, and the behavioural flops
are not proved against the library flops.

All four proofs pass with ``make gate-equiv`` at ae4b036, the netlist
proofs on the first rail guard of the full netlist of 39eb107
(``GATE_TOP='hrt_rail_guard$$hrt_pmc.u_limit_controller.g_rail[0].u_rail_guard'``,
25,874 cells and 2,163 flops). The whole target took 8 min 37 s with a peak
of 2,152 MB.

=================  ============  =======  =============  =====  ===========
Proof              Miter inputs  Latches  Verdict        Time   Peak memory
=================  ============  =======  =============  =====  ===========
``cells``          604           0        unsatisfiable  2 s    63 MB
``flops``          8             6        equivalent     0 s    40 MB
``netlist``        6,727         0        unsatisfiable  120 s  1,824 MB
``netlist_flops``  4,564         4,326    equivalent     372 s  2,101 MB
=================  ============  =======  =============  =====  ===========

ABC reduced the combinational miters to a constant by structural hashing
alone (0 AND gates), and the sequential netlist miter has 125,046 AND gates.

A copy of the rewritten cell sample with the AND of ``AND2x2`` turned into an
OR gave a satisfiable miter, and a copy of the flop sample's always blocks
with the set value of ``DFFASRHQNx1`` turned from 0 to 1 gave "Networks are
not equivalent", so both kinds of proof can fail. The full netlist is not
proved as a whole, because Yosys would need about 60 GB for it at the rail
guard's rate.

Verilator build
~~~~~~~~~~~~~~~

The build options sit in ``dv/gate/verilator.f``, which ``make gate-build``
also uses to verilate and compile one unit of a netlist alone, with the same
cell rewrite as ``make gate-sim``. Beside the flops as always blocks, the
build differs from a default one in three ways:

- The testbench is built with the selected test only. ``scripts/gate_sim.sh``
  copies the two test lists without the process of every other test, so
  Verilator drops the uncalled tests, and puts the copies first on the
  include path. The tests themselves are not changed.
- Lifetime analysis is off (``-fno-life -fno-life-post``). On the testbench it
  took most of the front-end time and it only removes dead assignments.
- Output files are split at 20,000 statements instead of 3,000. Every file
  includes the model header, which grows with the netlist.

Hierarchical blocks (``GATE_HIER_CELLS``) stay off. Verilator 5.052 hands
every block run the whole file list, so each block run parses the whole
netlist before it drops the other modules, and none needs less memory than
the parse of the full design. With them, the block runs of Verilator sit in
the generated makefile and run in the compile step, which has not been tried.

In three earlier runs on full netlists (b74b410 once, 39eb107 twice), with
the flops as instances of the behavioural modules, the front end reached 6.6
to 6.7 GB within a few minutes and then stayed flat with no output file until
it was stopped after 7, 19 and 20 minutes. Verilator
writes its stage times only at the end, so we measured how they grow on
units of the same netlist that finish. Each row below is one
``make gate-build GATE_TOP=... JOBS=2`` on the 39eb107 netlist, with the
stage times from Verilator's statistics file (``--stats``).

=====================  =======  ======  ==============  =========  ======  ===========
Part                   Cells    Flops   Flops as        Verilator  Inline  Peak memory
=====================  =======  ======  ==============  =========  ======  ===========
Rail guard 0           28,037   2,163   instances       25 s       0.5 s   255 MB
Rail guard 1 (debug)   28,031   2,163   instances       90 s       0.9 s   272 MB
Allocator              91,918   7,827   instances       135 s      21.9 s  794 MB
Limit controller       137,392  10,582  instances       188 s      37.0 s  1,174 MB
Rail guard 2           28,031   2,163   always blocks   75 s       0.3 s   251 MB
Limit controller       137,392  10,582  always blocks   293 s      3.5 s   1,151 MB
=====================  =======  ======  ==============  =========  ======  ===========

The runs with instances used the scripts of bbae4f2, the one marked debug
with ``GATE_VERILATOR_FLAGS='--debugi 2 --dumpi-tree 0'``. The runs with
always blocks used the scripts of ae4b036 and ran while the machine's load
average was about 30 on 8 cores. Their parse stages took two to four times as
long as in the runs with instances, so their times compare by stage rather
than in total.

The inline stage is the one that grows out of step with the design. Over
the three units with flop instances it took 0.5 s, 21.9 s and 37.0 s, while
the flops grew from 2,163 to 10,582. From the rail guard to the limit
controller the cells grew 4.9 times and every other large stage five to eight
times. A generated chain of flop instances showed the same, 2.3 s of
inlining for 5,000 flops and 40.0 s for 10,000. With the flops as always
blocks the limit controller spent 3.5 s in the inline stage, although its
parse stage took 12.2 s against 3.1 s. The stage that schedules the NBA
region (``sched-create-nba``) took 7.0 s and 8.8 s in the two limit
controller runs.

Note that the same generated chain written with always blocks spent 143 s of
158 s in ``sched-create-nba`` at 5,000 flops, against 0.7 s with instances.
We did not find the cause. The units of the real netlist do not show it.

The rail guard built with Verilator's own stage messages (``--debugi 2``)
took 90 s against 25 s without them, on a busier machine. Without
``--dumpi-tree 0`` they also write a tree file after every stage, 3.3 GB for
a rail guard before we stopped that run, so we read the statistics file
instead. The other candidates (``-fno-dfg``, ``-fno-gate``,
``-fno-const-bit-op-tree``, ``--timing`` on the netlist side and the split of
large always blocks) were not tried, because the inline stage was the only
one out of step on the units.

Two build steps
~~~~~~~~~~~~~~~

Both targets build the model in two steps through ``dv/gate/model_build.sh``,
each under its own memory cap, time limit and ``/usr/bin/time -v``:

- ``verilate``: Verilator with ``--cc --exe --main`` and without ``--build``,
  under the cap of ``GATE_MEMORY_GB``. The front end exits before anything
  is compiled, so its memory is free for the compile.
- ``compile``: ``make`` of the generated makefile with ``GATE_COMPILE_JOBS``
  jobs at ``GATE_OPT`` (``-O0`` by default). Left at 0, the job count is one
  per 4 GB of the cap and at most ``JOBS``, because each compiler of the full
  netlist passed 3 GB on its first files. Every process of this step is
  capped at the cap divided by the job count, so the jobs together stay
  within ``GATE_MEMORY_GB``.

Every 15 s the resident memory of the step's Verilator and compiler processes
is summed into ``progress.log``. A step that exits non-zero, is killed by the
kernel, hits its cap or passes its time limit (``GATE_STEP_TIMEOUT``, 6 hours
by default) fails the target. ``make gate-build`` links the model with
Verilator's own main and starts it once, which with no stimulus settles the
initial state at time 0 and ends, so the build ends in a binary that runs.

We measured the steps on units synthesized with ``make synth UNIT=`` on
721b043, each with ``make gate-build GATE_TOP=<unit> GATE_NETLIST=<netlist>
JOBS=2`` at the default cap (9 GB, two compile jobs of 4,608 MB each). The
largest process is the peak of ``/usr/bin/time -v`` of the step, and the step
total is the largest 15 s sample.

========================  ======  =====  =====  ==========  ==========  ===========  ==========  =========
Unit                      Cells   Flops  Files  Verilate    Front end   Compile      Largest     Step
                                                time        peak        time         compiler    total
========================  ======  =====  =====  ==========  ==========  ===========  ==========  =========
``hrt_sequencer``         747     160    6      1 s         28 MB       16 s         291 MB
``hrt_calibration_rail``  18,663  1,154  20     18 s        178 MB      35 s         427 MB      383 MB
========================  ======  =====  =====  ==========  ==========  ===========  ==========  =========

Both models ran (the calibration rail block at 5 MB), and the whole build of
the rail block took 53 s at a load average near 22. The sequencer's steps
were too short for a useful sample. During the compile the samples show no
Verilator process, where the single-step build kept the front end resident.
At a load average near 30 the rail block compiled all 20 files in 67 s at
``-O0`` (502 MB for its two compilers), and then at ``GATE_OPT=-O1`` only 2
of them in 530 s, with the same 426 MB for its two compilers, so ``-O0``
stays the default. We stopped the ``-O1`` run by hand.

Two runs checked the failure paths. On the sequencer
``GATE_STEP_TIMEOUT=10s`` stopped the compile with status 124, and on the
rail block ``GATE_MEMORY_GB=1 GATE_COMPILE_JOBS=8`` (128 MB a process) ended
the compile with "virtual memory exhausted". Both failed the target.

Note that Verilator compiles the model header into a precompiled header that
every compile job loads. By cell count the header of the full netlist should
be about 50 times that of the rail block (795 kB), so a compiler of the full
model needs far more than the unit figures above suggest. The split build
has not been run on a full netlist, because none is on the machine at this
revision.

Full netlist
~~~~~~~~~~~~

The full synthesis of 39eb107 has 977,791 cells. Its netlist is
``/tmp/full_synth/results/asap7/hrt_pmc/base/1_2_yosys.v``, so both checks
were run with ``GATE_NETLIST`` set to it. The rewrite with flops as always
blocks took 51 s on it and wrote 89,105 always blocks (88,221 of
``DFFASRHQNx1`` and 884 of ``DFFHQx4``).

``make gate-reset GATE_MEMORY_GB=11`` at db3380e passes: every control output
is known in each of the 64 cycles after the reset release. The script
rewrote 888,686 cells as assigns and kept 89,105 flops.

==========================  ==========  ============
Step                        Time        Peak memory
==========================  ==========  ============
Cell rewrite                36 s
Icarus compile              590 s       9,125 MB
Simulation                  263 s       3,110 MB
Whole target                891 s       9,125 MB
==========================  ==========  ============

The compile needs more than the default cap of 9 GB, so the target must be
run with ``GATE_MEMORY_GB=11`` or more. Free memory on the machine fell to
162 MB during the compile, which took 590 s against 165 s on the b74b410
netlist.

``make gate-sim GATE_MEMORY_GB=11 JOBS=2`` at ae4b036, with the flops as
always blocks, got through the Verilator front end but has no result. The
rewrite took 47 s. The front end, sampled once a minute, grew to 7,229 MB in
the second minute and to 8,530 MB in the seventh, stayed there to the
eighteenth minute and then wrote 582 C++ files. Its process stays resident
while ``--binary`` runs the C++ compile beneath it. The kernel ran out of
memory 1,284 s into the build and killed the front end process (8.4 GB),
while two compilers held 1.2 GB together. Left running, those two compilers
grew to 3.0 and 3.2 GB on the first files of the model before we stopped
them. The build therefore needs about 14.6 GB at ``JOBS=2``, more than its
11 GB reservation and the 9 GB default cap. The build now runs the front
end and the compile as two steps (Two build steps above), so the 8.4 GB is
free before the first compiler starts. At ``GATE_MEMORY_GB=11`` two compile
jobs get 5.5 GB each. The full netlist has not been built that way yet.

The full synthesis of bbae4f2 has 1,020,465 cells (929,590 rewritten and
90,875 flops), in ``/tmp/full_synth2/results/asap7/hrt_pmc/base/1_2_yosys.v``.
``make gate-reset GATE_MEMORY_GB=11`` on it has no result: its Icarus compile
was killed by the kernel after 565 s at 5,878 MB, when the machine ran out of
memory. ``make gate-sim`` on it was stopped during the cell rewrite, because
its build would have needed more than its reservation, as above.
