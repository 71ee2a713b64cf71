============
Known Issues
============

Each line names a feature not yet built, a target not yet met or measured, a
weakness found by review or probing, or a test that fails, with its reason.
None of them fails CI unless stated.

Features not yet built
======================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and effect
   * - shared lane groups for short rows
     - Small nodes and a node's last group do not share a lane group with the
       following nodes, and normalization takes one node result per cycle.
       Results are unaffected, but short-row jobs lose up to three quarters
       of the tree's row positions, so use case 2 (3.5 edges per cycle) is
       at risk. The lane-group and node-result types carry one node each and
       must change first.
   * - next node's edges filling free row positions for max and min
     - Part of the same change. The second review's case on max pooling of
       16-element rows at modest degrees stays open until it is built.
   * - SymbiYosys proofs of the reorder buffer and MSHR merging
     - Not written. The properties exist as concurrent assertions in the RTL
       and run in every simulation; the protocol models check the same rules
       at small sizes.
   * - line and branch coverage, formal and mutation targets in CI
     - Coverage (Verilator) and formal runs are not set up. The mutation
       table covers part of the units and runs outside CI.
   * - synthesis of the full design, timing, place and route, equivalence
     - No synthesis run has timed the whole design at 400 MHz, and no layout
       exists. Unit designers estimated single units against 2.5 ns only.

Targets missed
==============

The test below stays in the suite and fails on its figure only. It is listed
in ``dv/known_failures.txt``, so it is reported on every run and not counted
as a failure.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Target
     - Figure
     - Requirement
     - Reason
   * - use case 2, max pooling on 16-element BF16 rows, edges per cycle
       (``make test-top_usecase_2``)
     - 3.25
     - at least 3.5
     - Short-row groups hold rows of one node only, so nodes of degree not a
       multiple of four leave row positions empty (see shared lane groups
       above).

Weaknesses
==========

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Description
   * - area
     - Normalization combines partials with three 64-lane adder levels
       instead of one shared bank, and the reorder and unpack units keep
       large output and input buffers in flops.
   * - CI time
     - ``.ci/run`` took 50 minutes on 8 cores from a clean clone, far past
       the ten-minute aim, mostly in the Verilator build of the top, the
       top-level runs and the mutation runs.
   * - cache banks held during a port-1 change
     - While a change of the port-1 setting waits for its drain point, a
       cache bank whose stage 3 holds a read that would change port takes no
       further lookup, hits included, until the switch. Results are
       unaffected.
   * - expected-assertion run on one simulator
     - ``unit_rd_mgr_stray_return``, which must fire the read manager's
       ReturnWasOutstanding assertion, runs on the simulator only.
   * - index streams at job boundaries of low-degree jobs
     - The walker's eight-line row-pointer window lets the next job's edge
       range out only once at most 96 nodes of the current job are left, so
       low-degree jobs still lose part of a round trip at each boundary. A
       probe of back-to-back 200-node jobs of average degree 4 at a 150-cycle
       latency measured 1.9% index demand stall cycles. No test in the suite
       covers it.
