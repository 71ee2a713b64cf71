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
   * - aligned blocks for sum, weighted sum and mean on short rows
     - Nodes of these operations do not share lane groups, so short-row sums
       lose row positions at small degrees (3.66 edges per cycle at Poisson
       degree 16, 3.37 at degree 8). Results are unaffected. Max and min fill
       groups across nodes.
   * - several short rows per output piece
     - Normalization emits one row per output piece, so rows shorter than a
       line (an 8-element FP32 row is 32 bytes) leave at one row per cycle
       and use only part of the write port.
   * - place and route, equivalence, netlist simulation
     - ``make synth`` synthesizes and times both builds at full size. No
       layout, equivalence check or gate-level run exists, and no netlist has
       been started from X.

Targets missed
==============

.. list-table::
   :header-rows: 1
   :widths: 30 20 14 36

   * - Target
     - Figure
     - Requirement
     - Reason
   * - 400 MHz at the slow corner (``make synth``)
     - default build on main: -889 ps on the layout estimate (3,389 ps),
       -997 ps with ideal clocks, TNS -8,306 ns. Before the edge-beat join,
       the filled max and min groups, the abort hold and the access-side
       restructuring were merged, the same flow reached -111 ps (2,611 ps)
       and -171 ps.
     - 2,500 ps
     - The worst paths run from the index streamer's demand pointer through
       the edge-beat join into the beat register and into the 64-bit
       index-stall counter in writeback (about 50 levels), and through
       unpack's row counting of the filled groups. The synthesis tool
       relaxes the whole clock when one path misses by far, so every unit
       reads worse in that run. Earlier attempts fixed the reorder retire
       select, the FP32 adder and multiplier stages, the writeback row
       offset, the gather issue multiply, the walker and the cache switch.
       Still open besides: the scaler's rounding and product sum, the degree
       reciprocal and the FP32 multiplier's rounding stage.
   * - CI run time
     - 61 minutes on 8 cores (``.ci/run`` from a clean clone, of which the
       top's Verilator build took 58)
     - half an hour
     - The top's Verilator build with coverage puts most of the design into a
       few very large C++ files, which compile on one core each. The other
       steps ran beside it, the longest being the reduction harness's
       Verilator build (29 minutes). Making only the
       testbench top public to the VPI would shrink the generated code by
       about a third, which was not tried.

Weaknesses
==========

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Description
   * - area
     - The reorder and unpack units keep large output and input buffers in
       flops, the filled max and min groups add about 14,000 flops in unpack
       and the reduction, and the cache tags are flop arrays.
   * - storage table
     - The storage table of the architecture does not match the RTL (cache
       tags and the slot table in flops, index buffers, writeback and
       normalization in macros).
   * - synthesis timing models
     - The synthesis tool's layout estimate and its ideal-clock timing of one
       netlist differed by up to 250 ps until a 5% derate was added, and
       results move by about 100 ps between runs.
   * - reset timing exception
     - The constraints do not time asynchronous clear pins, because the reset
       net is unbuffered before placement. Layout must drop this exception
       once the reset net is buffered.
   * - access-side timing fixes
     - The gather issue multiply, index streamer limit, walker line count and
       split decision, and cache switch pick were restructured without added
       latency and synthesized unit by unit. Gather issue's stride register
       still drives every product of its lane, and the walker's start path
       (two 48-bit adds behind the start-tag select) missed by 51 ps when the
       walker was synthesized alone.
   * - normalization file size
     - ``abx_norm_pack.sv`` holds about 720 lines of logic, past the 600-line
       guide.
   * - odd partial counts on long rows
     - A chunk of more than 32 lanes with an odd number of partials in use
       takes one cycle more than its reads in normalization.
   * - cache banks held during a port-1 change
     - While a change of the port-1 setting waits for its drain point, a
       cache bank whose stage 3 holds a read that would change port takes no
       further lookup, hits included, and its fill writes wait, until the
       switch. Results are unaffected (design review R3-6).
   * - port-1 bound and hold delay
     - The bound of 14 port-1 transfers after a disabling write assumes that
       the hold reaches gather issue and the cache within one cycle, which no
       document states (design review R3-5). ``top_port1_held`` saw at most
       12.
   * - aborted job's index reads
     - After an abort takes effect, an aborted job can still issue up to 6
       index or weight reads per stream (10 per job) for lines its streams
       took before the abort. The bound is specified and tested, but the
       queues are not flushed.
   * - index streams at job boundaries of low-degree jobs
     - The walker's eight-line row-pointer window lets the next job's edge
       range out only once 80 to 95 nodes of the current job are left
       (design review R3-4), so low-degree jobs still lose part of a round
       trip at each boundary. ``make test-top_max_pooling_low_degrees``
       prints the stall share on 300-node max-pooling jobs: 8.9% of cycles at
       average degree 8 and 25.6% at degree 5, with 3.32 and 2.71 edges per
       cycle.
   * - edge beats of short nodes
     - A beat holds at most two slots, and an item that finds the beat
       generator empty is not joined to the next one, so nodes of one to
       three edges still leave lanes empty (2.2 to 2.7 edges per beat at mean
       degree 3). At Poisson degree 16 beats carry 4.0 edges.
   * - edge beats with unequal line phases
     - A weighted sum whose index and weight arrays sit at different offsets
       within a line is not described by the beat rules (design review
       R3-11), and no test covers it.
   * - node-result queue admission
     - The rule that keeps a burst of degree-1 short-row max nodes from
       overfilling the reduction's node-result queue is not documented
       (design review R3-7), and no test drives that burst.
   * - unaligned BF16 output rows
     - An output stride that is not a multiple of 64 bytes makes an entry
       span two lines, which the normalization's description does not cover
       (design review R3-9). No test covers it.
   * - known failures mask other failures
     - A failure of a test listed in ``dv/known_failures.txt`` is counted as
       its known failure whatever its message.
   * - formal proofs of the reorder buffer and the cache bank
     - Bounded at 8 and 14 cycles from reset, because the property-directed
       engine did not converge. A fault that needs a longer trace is not
       found by them. Only the oldest entry's progress is proved, not the
       bound from an entry's write to its retirement.
   * - formal harness coverage
     - The reorder harness checks no line data and writes no slot facts. The
       bank harness has no invalidate and sees 4 lines in 2 sets, so nothing
       is evicted. The read manager is proved at 3 IDs with 1-bit addresses
       and destinations.
   * - coverage of the reduction
     - 83% of the reduction tree's branches and 91% of the reduction's are
       hit, because Verilator counts no hits in their identity-value
       functions. Abort in mid-hub and
       hub split are hit only a few times. Code that only the parameter-end
       builds elaborate runs on the simulator alone and is not counted.
   * - expected-assertion run on one simulator
     - ``unit_rd_mgr_stray_return``, which must fire the read manager's
       ReturnWasOutstanding assertion, runs on the simulator only.
   * - new top-level runs on one simulator
     - The short-row mixes, the held port-1 change, dispatch priority,
       low-degree pooling and the abort-with-reads-held runs are registered
       on the simulator only.
