============================
Abbeyleix-GNN Implementation
============================

The block is synthesized whole, at full size, on the ASAP7 platform of
OpenROAD-flow-scripts. Standard cells come from the RVT libraries at the slow
corner (SS, 0.63 V, 100 C), and every array above 4,096 bits is a fakeram7 or
fakeregfile macro chosen by the RAM wrappers. Smaller arrays are built from
flops. ``make synth`` synthesizes each shipped build (the default build and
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
neighbor reorder, unpack, reduction, normalization and writeback. Everything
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
cannot read, so a summary is never made from part of a run.
