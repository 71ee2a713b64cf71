============================
Abbeyleix-GNN Implementation
============================

The block is synthesized whole, at full size, on the ASAP7 platform of
OpenROAD-flow-scripts. Standard cells come from the RVT libraries at the slow
corner (SS, 0.63 V, 100 C). Every array above 4,096 bits behind the RAM
wrappers is a fakeram7 or fakeregfile macro chosen by the wrapper, and every
other array is built from flops (Abbeyleix-GNN Architecture, section
Storage). The neighbor sampler's line store tags are one exception to the
4,096-bit rule. They take 5,376 bits of flops, because an associative store
is compared in parallel on every lookup and cannot be a one-read macro. ``make synth`` synthesizes each shipped build (the default build and
the cache-less build) and prints its figures.

Synthesis
=========

The netlist is built against the slow-corner Liberty of the standard cells
and the macros, with the technology, cell and macro LEF giving wire loads.
The port declarations in ``rtl/macros/blackbox_stubs.sv`` stand for the
macros, which stay black boxes timed by their Liberty models. Assertions are
compiled out by the ``SYNTHESIS`` macro. Cells that the platform keeps out
of layout (the smallest drive strengths, scan flops and integrated clock
gates) are not used.

The units keep their hierarchy so that area and flops can be reported per
unit: the command processor, CSR walker, index streamer, gather issue,
feature cache (in builds that have one), the three AXI read managers,
neighbor sampler, neighbor reorder, unpack, reduction, normalization and
writeback. Everything
inside a unit is flattened. The buffer trees of wide data nets (the select
lines of large multiplexers, registers that feed many data pins) are built in
the netlist rather than left to layout, so the timing of the netlist includes
them. The clock and the reset are left to layout.

Constraints
===========

The constraints are in ``syn/abx_top.sdc`` and use only commands that
OpenROAD reads. Times are in picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - clock ``clk`` period
     - 2,500
     - ``clk_i``
   * - setup uncertainty
     - 50
     - ``clk``
   * - hold uncertainty
     - 20
     - ``clk``
   * - maximum input delay
     - 600
     - every input but ``clk_i``
   * - minimum input delay
     - 100
     - every input but ``clk_i``
   * - maximum output delay
     - 600
     - every output
   * - minimum output delay
     - 100
     - every output
   * - maximum transition
     - 320
     - the whole design

The uncertainty stands for the skew and jitter of a clock tree that does not
exist yet. The transition limit is the library's own, so that wide nets are
buffered in synthesis as layout would buffer them, and the reported paths
include those buffers.

Timing exceptions
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Exception
     - Reason
   * - false path from ``rst_ni``
     - The reset is asserted asynchronously and released through the
       two-flop synchronizer ``abx_rst_sync``, so no path from the port has
       a clock relationship to time.
   * - false path to every asynchronous clear pin
     - The synchronized reset drives every flop's clear through one net,
       which has no buffer tree before placement. Recovery and removal on
       that net are not meaningful until layout has built the tree, so only
       data pins are timed before placement. Layout must time these pins
       once the reset net is buffered.

No other exception exists. A path that misses the clock is fixed in the RTL.

Reports
=======

Each run writes its netlist and reports to ``build/syn/<build>``, and
``syn/report.py`` summarizes them in ``summary.txt`` there. Two worst slacks
are given because the two timings differ.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Figure
     - Meaning
   * - worst slack, layout estimate
     - The synthesis tool's own estimate of the placed design, with wire
       lengths from a rough placement, a clock tree and register-to-register
       paths lengthened by 5%. The netlist is optimized against this figure.
       The derate keeps adders and incrementers from being built as slow
       chains wherever the estimate shows a little time to spare.
   * - worst slack, ideal clocks
     - The netlist timed with ideal clocks and wire loads by fan-out. The
       total negative slack, the ten worst paths and the failing endpoints
       per instance come from this timing.
   * - period reached
     - The clock period less the estimate's worst slack when it is negative.

The summary also lists the ten worst paths by start and end point with their
levels of logic, the failing endpoints per unit instance, standard-cell area
and flop count per unit, and every macro with its count. The script fails
when a report or one of its sections is missing or holds a line that it
cannot read, so a summary is never made from part of a run. The memory
report ``memories.rpt`` of the same folder lists every array that synthesis
recognized as a memory and built from flops, with its words, width and ports.
The summary does not read it.

Layout
======

The block is far too large for one layout run, so the units are laid out one
by one, each at full size. ``make pnr`` synthesizes every unit of
``PNR_UNITS`` in ``pnr/pnr.mk`` on its own, takes it through the stock
OpenROAD-flow-scripts on ASAP7 from floorplan to the final reports with the
router, and proves the routed netlist equal to the RTL. ``make pnr-<unit>``
does the same for one unit (for example ``make pnr-reduce_tree``), and
``make pnr-report`` prints the table of `Pass criteria`_ for every unit from
the runs already made. Every unit uses the same flow configuration,
``pnr/config.mk``, where a block keyed on ``PNR_UNIT`` may change a unit's
layout settings, and the same constraints, ``pnr/unit.sdc``.
``tools/README.rst`` names the tools that run each step.

Together the units make up the default build of the top. A unit's top module
is ``abx_<unit>`` unless ``PNR_TOP_<unit>`` names another, and
``PNR_PARAMETERS_<unit>`` gives its parameter overrides. Synthesis, layout
and the equivalence check all take the module and parameters from these
variables. The two read managers are one module with two parameter sets,
which are those that ``abx_top`` passes in the default build.

.. list-table::
   :header-rows: 1
   :widths: 24 30 12 34

   * - Unit
     - Top module
     - Copies
     - Contents
   * - ``cmd``
     - ``abx_cmd``
     - 1
     - command processor
   * - ``csr_walker``
     - ``abx_csr_walker``
     - 1
     - CSR walker
   * - ``index_streamer``
     - ``abx_index_streamer``
     - 1
     - index streamer
   * - ``sampler``
     - ``abx_sampler``
     - 1
     - neighbor sampler
   * - ``gather_issue``
     - ``abx_gather_issue``
     - 1
     - gather issue
   * - ``rd_mgr_desc``
     - ``abx_axi_rd_mgr``
     - 1
     - descriptor read manager (256-bit data, 64 IDs, 5 clients, 2 beats)
   * - ``rd_mgr_feat``
     - ``abx_axi_rd_mgr``
     - 2
     - feature read manager (512-bit data, 192 IDs, 2 clients, 1 beat)
   * - ``feature_cache_bank``
     - ``abx_feature_cache_bank``
     - 8
     - one bank of the feature cache
   * - ``feature_cache_core``
     - ``abx_feature_cache_core``
     - 1
     - the feature cache without its banks
   * - ``neighbor_reorder``
     - ``abx_neighbor_reorder``
     - 1
     - neighbor reorder
   * - ``unpack``
     - ``abx_unpack``
     - 1
     - unpack
   * - ``reduce_tree``
     - ``abx_reduce_tree``
     - 1
     - reduction tree
   * - ``reduce_core``
     - ``abx_reduce_core``
     - 1
     - the reduction without its tree
   * - ``norm_pack``
     - ``abx_norm_pack``
     - 1
     - normalization and pack
   * - ``writeback``
     - ``abx_writeback``
     - 1
     - writeback and counters

The copies are the instances in the default build (``PNR_COPIES_<unit>``,
one unless given). ``make pnr-cells`` multiplies the cells of each unit's
synthesis by its copies and compares the sum with the cells of the top's own
synthesis (``make synth-default``). The top synthesis optimizes across the
borders of all but its kept units, adds the top's glue logic and uses the
top's constraints, so the two totals differ. The check prints both, the
difference for each module that the top keeps, and fails when a report is
missing or the totals differ by more than ``PNR_CELLS_TOLERANCE`` (10% of the
top's cells).

The unit is synthesized against the slow-corner Liberty as in `Synthesis`_,
flattened, and with every register holding its RTL value rather than its
complement, which the equivalence check needs. The macros that its RAM
wrappers picked are read off the netlist and passed to the flow with their
LEF and Liberty views. Timing is measured after detailed routing, on
extracted parasitics, at two corners.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - slow corner ``WC``
     - SS RVT cells, 0.63 V, 100 C, and the macros
   * - fast corner ``BC``
     - FF RVT cells, 0.77 V, 25 C, and the macros
   * - core utilization
     - 45%, aspect ratio 1, 2 um margin
   * - placement density
     - 0.60
   * - macro halo
     - 2 um on each side

The fakeram7 and fakeregfile macros have one Liberty model only, which is
used at both corners.

Unpack, the feature-cache core and the reduction core keep the common
settings except the core utilization, 30%, 20% and 40%, and the cache core
places its pins one track apart. Their 12,359, 16,327 and 14,980 ports do
not fit the edges of a die at 45%.

The cache core also repairs hold to a margin of 10 ps rather than 0
(``HOLD_SLACK_MARGIN``). Hold is repaired after clock tree synthesis and
after global routing, but not after detailed routing, which moves the hold
slack of the core's input paths by a few picoseconds. Without the margin,
repair after global routing left no violation, and detailed routing then
took 76 endpoints to -1.1 ps at ``BC``. With it, the routed unit holds by
2.6 ps at ``BC`` with 11,507 hold buffers.

The sampler takes the reorder's macro pin access and its 4 um macro halo
(see `Neighbor reorder settings`_) and otherwise the common settings. Its 20
fakeregfile_128x64 and 2 fakeregfile_64x64 macros are placed close together,
and with the common settings the router left 1,394 violations after five
rounds, 1,378 of them on M4 within 1 um of the fakeregfile_128x64 macros and
most against their supply bars.

Reduction core settings
-----------------------

The reduction core is laid out at 40% utilization, with hold repaired to a
margin of 50 ps. The job context's sampling fields brought its ports to
14,980, and at 45% the die edges give 14,808 pin positions at every second
track. Detailed routing takes up to about 40 ps of hold slack from its input
paths from the reduction tree (``tree_lanes_i`` and ``tree_level1_i`` to the
exit registers of the accumulate stage), the worst of which pass through an
input buffer alone between port and flop. Three runs at 40% on this RTL
(``make pnr-reduce_core``) gave the figures below. The runs without a margin
and at 30 ps were made with a minimum output delay of 0, which does not
bear on these input paths.

.. list-table::
   :header-rows: 1
   :widths: 16 20 16 16 32

   * - Hold margin
     - Hold buffers
     - WC hold
     - BC hold
     - Endpoints below zero
   * - 0
     - 9,980 (2.9%)
     - -14.0
     - -4.0
     - 148
   * - 30 ps
     - 25,815 (7.1%)
     - -7.8
     - -0.2
     - 14
   * - 50 ps
     - 72,021 (17.5%)
     - 14.2
     - 18.1
     - none

In each run, hold repair after global routing ended at its margin (+8.3 ps
in the run without one), so the shortfall comes from detailed routing alone.
The margin holds the unit at the cost of 62,041 more hold buffers than the
run without one.

Neighbor reorder settings
-------------------------

The neighbor reorder takes the settings below in place of the common ones,
from a block of ``pnr/config.mk`` that applies when ``PNR_UNIT`` is
``neighbor_reorder``. The clock tree must reach its 30,057 registers and 192
macros at nearly the same latency. A first run used the common settings on
an earlier version of the unit (266,754 cells after synthesis). Its clock pin
sat at a corner of the die and the tree came out unbalanced, with 428 to
784 ps of latency over 10 to 21 levels. Hold repair has no setting of its
own in this unit.

With these settings and the ports timed from a flop (see `Layout
constraints`_), the unit passes every criterion with 8,653 hold buffers
(3.6% of its cells) and a tree of 317.2 to 384.1 ps at WC
(``make pnr-neighbor_reorder``). Under the earlier constraints, which timed
the ports from the ideal clock, hold repair added 43,827 to 68,185 buffers.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Setting
     - Value
     - Purpose
   * - core utilization
     - 50%
     - a smaller die and a shorter clock tree
   * - clock pin
     - middle of the left edge (``pnr/clock_pin.tcl``)
     - a shorter clock trunk
   * - clock tree
     - skew limit 60 ps, slew aim 75 ps at the registers, 64 sinks per leaf
     - a balanced tree of few levels
   * - macro fence
     - 10 um inside the core (``pnr/macro_fence.tcl``)
     - rows for the port buffers along every edge
   * - macro halo
     - 4 um on each side
     - kept from the last run that passed, and not tried at 2 um
   * - macro pin access
     - M5 obstruction over each macro's pin strip
       (``pnr/macro_pin_access.tcl``)
     - the router reaches the pins by M4 from outside the macro

The pins of the register-file macros are small squares on M4 next to the
macro's own supply bars. A via dropped onto such a pin needs an M4 patch that
runs into the bars, and in a run without the obstruction this left 14,238
router violations after four rounds, nearly all at the pin edges of the
fakeregfile_128x64 macros, so the router gave up with nets unrouted.

Layout constraints
------------------

A unit laid out alone meets its neighbours only at its ports. Both sides of
every unit boundary sit on the same clock tree, so the period is split
between the unit that drives a port and the unit that receives it, and the
two shares and the wire between them add up to one period. The same budgets
are used when a unit is synthesized alone (``syn/abx_unit.sdc``, which adds
the uncertainty and the reset exceptions of `Constraints`_) and in layout
(``pnr/unit.sdc``).

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Share of the period
     - Time (ps)
     - Constraint
   * - driving unit, clock edge to output port
     - 900
     - maximum output delay 1,600
   * - wire between the units
     - 200
     - included in the maximum input delay
   * - receiving unit, input port to register, setup included
     - 1,400
     - maximum input delay 1,100
   * - driving unit, output held after its own clock
     - 40
     - minimum output delay -40
   * - receiving unit, input stable after its own clock
     - 20
     - minimum input delay 20
   * - skew between the clock trees of neighbouring units
     - 20
     - met by the clock tree of the top

The driving side gets less than the receiving side because outputs leave
registers through at most a select and a buffer, while inputs are often
decoded before they reach a register. A path from an input port straight to
an output port would need both shares inside one unit, so it has no budget
and fails these constraints. Such paths must be registered on one side.

In layout every port delay counts from the clock's arrival at one flop of
the unit (``-reference_pin``), the first flop that the timer lists. A
neighbour on the same tree launches and captures the port at about that
arrival, which the timer takes from the built tree at each corner. The tree
is about half as slow at the fast corner as at the slow one (190 to 213 ps
against 355 to 379 ps in the first layout run of the command processor), so
no single latency figure serves both corners. Ports timed from a virtual clock at the slow-corner
latency made every output need about 150 ps of hold delay at the fast
corner. The first layout runs of the command processor and the two read
managers, under those constraints, reached the hold buffer limit and missed
hold at ``BC`` by 6.2 to 15.4 ps.

Before the tree is built the clock carries the unit's ``PNR_CLOCK_LATENCY``
(in ``pnr/pnr.mk``, 400 ps unless a unit sets its own) as ideal latency, and
output delays count from it. Input delays count from the clock edge until the
tree is built, so input paths are timed that much more loosely during
placement and fully by the repairs after clock tree synthesis.
``pnr/final.tcl`` writes the tree's latency at each corner to
``6_clock_latency.rpt``.

The reset input is timed like any other input, so recovery and removal at
every asynchronous clear are checked through the reset buffer tree that
layout builds. No timing exception exists in layout.

Units synthesized alone under the port budgets
----------------------------------------------

``make pnr-syn-UNIT`` synthesizes a unit alone against ``syn/abx_unit.sdc``.
Every path that ran from an input straight to an output has been registered
on one side, and every job-context input reaches registers only, so no unit
needs a timing exception. The synthesis of each unit in the runs of
`Results`_ gave the slacks below, with ideal clocks. The worst endpoint is
given where no path fails. The index streamer, the sampler, gather issue and
writeback miss on paths from input ports, and each of them meets setup after
layout.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Unit
     - Slack (ps)
     - Worst path
   * - ``cmd``
     - +22.1
     - ring 1's slot read register (``slot_rd_q``) to ring 2's fetch register
   * - ``csr_walker``
     - +82.3
     - ``c_prev_q`` to ``c_left_q``
   * - ``index_streamer``
     - -26.3
     - ``item_i`` to the beat generator's ``bg_left_q`` (7 endpoints)
   * - ``sampler``
     - -140.2
     - ``job_ctx_i`` to the lookup stage's ``b_q`` (29 endpoints)
   * - ``gather_issue``
     - -87.4
     - ``job_ctx_i`` to the node list's ``node_q`` (4 endpoints)
   * - ``rd_mgr_desc``
     - +314.0
     - ``rid_q`` to ``rsp_err_o``
   * - ``rd_mgr_feat``
     - +136.9
     - ``m_axi_rid_i`` to the ID table read register
   * - ``feature_cache_bank``
     - +254.4
     - ``rd_ready_i`` to the MSHR target register
   * - ``feature_cache_core``
     - +120.0
     - read slot register to ``fill_req_o``
   * - ``neighbor_reorder``
     - +179.1
     - ``alloc_meta_i`` to a bank's byte register
   * - ``unpack``
     - +160.3
     - ``start_lane_q`` to ``out_q``
   * - ``reduce_core``
     - +47.6
     - skid register through the issue stage's result forming to the node
       queue's push register
   * - ``reduce_tree``
     - +156.0
     - sum and carry words of a multiplier through its carry-select add to
       the product register
   * - ``norm_pack``
     - +49.3
     - level-2 pairing index (``in_index_q``) through the operand select into
       the first stage of a combine adder
   * - ``writeback``
     - -67.7
     - ``m_axi_bresp_i`` to the job table's row count (8 endpoints)

Pass criteria
-------------

``pnr/report.py`` reads the flow's reports of each unit and fails the unit
when its folder, a report or one of its figures is missing, or when any of
these does not hold:

* every signal net that joins two pins or more has a routed wire;
* the detailed router reports no DRC violation;
* the worst setup and the worst hold slack are 0 or more at both corners;
* the equivalence check ends with a proof (exit code 0).

The slacks of each corner, the routed and unrouted nets, the cells and the
hold buffers are written by ``pnr/final.tcl``, which the flow runs after its
final report. The report prints one row per unit with its result, cells, hold
buffers and their share of the cells, macros, area, utilization, the setup
and hold slack at each corner, DRC violations, unrouted nets, the
equivalence check's exit code, and the run times of the flow and the check.
A figure that could not be read is shown as ``-`` and fails the unit.

Equivalence
-----------

The routed netlist (``6_final.v``, without fill and tap cells) is compared
with the unit's RTL, read unoptimized as the reference. Registers may be
merged or duplicated, and each power-up state of the netlist must act as
some power-up state of the RTL. The macros are compared at their pins. Only
``clk_i`` is a clock, and a check that does not finish within its budget of
1,800 seconds fails.

Results
-------

Figures from ``make pnr-UNIT``, one run of each unit under the constraints
of `Layout constraints`_. The last column names the main commit whose RTL of
the unit was laid out. The RTL of every unit laid out from ``dcc8201`` or
``1104834`` is the same at ``5c3502d``. The rows were run two at a time on 4
threads each, beside simulations and syntheses, except ``cmd``, which ran on
2 threads beside a netlist run. Cells are standard cells after routing, tap cells
included and fill cells left out. Area and utilization include the macros.
Slacks are in picoseconds. Run times are the flow from floorplan to final
report and the equivalence check, and vary with the machine's load.

.. list-table::
   :header-rows: 1
   :widths: 16 8 10 6 8 8 7 7 7 7 5 7 12 7 9

   * - Unit
     - Cells
     - Hold buffers
     - Macros
     - Area (um2)
     - Utilization
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted nets
     - Equivalence
     - Flow (s)
     - RTL
   * - ``cmd``
     - 65,133
     - 764 (1.2%)
     - 0
     - 9,327
     - 49.0%
     - 398.3
     - 0.9
     - 729.9
     - 8.2
     - 0
     - 0
     - proved (25 s)
     - 131
     - ``5c3502d``
   * - ``csr_walker``
     - 57,067
     - 210 (0.4%)
     - 0
     - 7,939
     - 48.6%
     - 392.9
     - 28.8
     - 651.0
     - 18.0
     - 0
     - 0
     - proved (17 s)
     - 77
     - ``dcc8201``
   * - ``index_streamer``
     - 33,604
     - 165 (0.5%)
     - 16
     - 8,446
     - 47.4%
     - 231.3
     - 24.7
     - 591.9
     - 19.8
     - 0
     - 0
     - proved (8 s)
     - 59
     - ``dcc8201``
   * - ``sampler``
     - 125,978
     - 2,207 (1.8%)
     - 22
     - 23,512
     - 47.9%
     - 187.5
     - 14.3
     - 646.3
     - 12.6
     - 0
     - 0
     - proved (85 s)
     - 164
     - ``dcc8201``
   * - ``gather_issue``
     - 45,367
     - 395 (0.9%)
     - 0
     - 6,976
     - 48.9%
     - 104.8
     - 10.4
     - 633.5
     - 11.1
     - 0
     - 0
     - proved (17 s)
     - 112
     - ``1104834``
   * - ``rd_mgr_desc``
     - 7,991
     - 85 (1.1%)
     - 0
     - 1,028
     - 50.4%
     - 460.8
     - 27.5
     - 690.2
     - 10.4
     - 0
     - 0
     - proved (2 s)
     - 39
     - ``1104834``
   * - ``rd_mgr_feat``
     - 19,694
     - 217 (1.1%)
     - 0
     - 2,645
     - 48.9%
     - 498.0
     - 3.8
     - 751.1
     - 7.9
     - 0
     - 0
     - proved (3 s)
     - 48
     - ``1104834``
   * - ``feature_cache_bank``
     - 76,662
     - 874 (1.1%)
     - 2
     - 16,326
     - 47.1%
     - 328.5
     - 35.8
     - 618.0
     - 15.5
     - 0
     - 0
     - proved (19 s)
     - 123
     - ``dcc8201``
   * - ``feature_cache_core``
     - 178,985
     - 11,507 (6.4%)
     - 0
     - 22,099
     - 23.8%
     - 133.3
     - 3.8
     - 523.5
     - 2.6
     - 0
     - 0
     - proved (22 s)
     - 351
     - ``dcc8201``
   * - ``neighbor_reorder``
     - 238,233
     - 8,653 (3.6%)
     - 192
     - 57,303
     - 54.4%
     - 192.1
     - 24.8
     - 534.5
     - 17.5
     - 0
     - 0
     - proved (40 s)
     - 416
     - ``dcc8201``
   * - ``unpack``
     - 242,660
     - 8,819 (3.6%)
     - 0
     - 29,280
     - 33.9%
     - 473.5
     - 22.0
     - 714.0
     - 10.6
     - 0
     - 0
     - proved (85 s)
     - 347
     - ``dcc8201``
   * - ``reduce_tree``
     - 415,229
     - 2,775 (0.7%)
     - 0
     - 53,073
     - 47.7%
     - 223.9
     - 28.1
     - 542.4
     - 14.3
     - 0
     - 0
     - proved (108 s)
     - 420
     - ``dcc8201``
   * - ``reduce_core``
     - 411,571
     - 72,021 (17.5%)
     - 64
     - 65,286
     - 46.6%
     - 231.7
     - 14.2
     - 558.6
     - 18.1
     - 0
     - 0
     - proved (101 s)
     - 338
     - ``dcc8201``
   * - ``norm_pack``
     - 541,052
     - 12,834 (2.4%)
     - 27
     - 76,359
     - 47.6%
     - 336.3
     - 16.8
     - 622.8
     - 9.6
     - 0
     - 0
     - proved (186 s)
     - 350
     - ``dcc8201``
   * - ``writeback``
     - 76,020
     - 916 (1.2%)
     - 9
     - 12,858
     - 47.8%
     - 211.1
     - 13.7
     - 579.2
     - 12.7
     - 0
     - 0
     - proved (23 s)
     - 94
     - ``1104834``

Every unit in the table passes every criterion of `Pass criteria`_, each at
its first run. The hold buffers are 0.4 to 6.4% of the cells in every unit
but the reduction core, whose 72,021 (17.5%) come from its 50 ps hold margin
(see `Reduction core settings`_). The worst hold slacks of the feature read
manager (3.8 ps at ``WC``), the cache core (2.6 ps at ``BC``) and the
command processor (8.2 ps at ``WC``) are thin.
