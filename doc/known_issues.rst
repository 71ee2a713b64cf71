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

Both tests below stay in the suite and fail on their figure only. They are
listed in ``dv/known_failures.txt``, so they are reported on every run and
not counted as failures. No attempt at either target has been made yet.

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
   * - use case 6, index demand stall cycles over back-to-back jobs with
       sequential streams (``make test-top_usecase_6``)
     - 8.4%
     - under 1%
     - About one round trip (142 cycles) is lost at every job boundary with
       200-node jobs: the next job's edge range reaches the index streamer
       only once the CSR walker has finished the current job, so its first
       index line is requested late. The index streamer alone measures 0.75%
       (``make test-unit_index_streamer``).

Weaknesses
==========

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Description
   * - port-1 enable changed while cache jobs run
     - Gather issue drains its own reads before switching, but a cache fill
       or non-allocating read already waiting on the giving port moves to the
       other port when the setting changes, which would break the request's
       handshake. Found by reading the design. ``test_port1_toggle_cached``
       (``make test-top_control``) toggles the setting six times during
       cached jobs with the giving port stalled and has not reproduced it.
   * - descriptor read-ahead
     - The command processor reads up to four descriptors ahead of dispatch
       per ring and compares priorities only among rings whose next
       descriptor has arrived, so the dispatch order can depend on memory
       latency. Disabling or aborting a ring discards its read-ahead, which
       is read again later.
   * - area
     - Normalization combines partials with three 64-lane adder levels
       instead of one shared bank, and the reorder and unpack units keep
       large output and input buffers in flops.
   * - port-1 reads after the disable write
     - After a write that clears port 1's enable, up to 4 bypassed and up to
       32 cached reads are still presented on port 1 before STATUS shows the
       change. The specification does not say whether reads in that window
       must already be held.
   * - CI time
     - ``.ci/run`` took 50 minutes on 8 cores from a clean clone, far past
       the ten-minute aim, mostly in the Verilator build of the top, the
       top-level runs and the mutation runs.
   * - write-error test tolerance
     - The top-level write-error test allows two cycles after the error
       response before a new burst counts as late, where the design needs
       none.
