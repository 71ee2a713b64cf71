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
   * - layout of the reduction tree and normalization
     - ``make pnr`` holds both units in its list and synthesizes them (339,000
       and 420,000 cells), but neither has been taken through the router, so
       no layout, timing or equivalence figure exists for them. Their lane
       count is a package constant, so a reduced-size run needs an RTL change.
   * - netlist runs beyond the main path
     - ``make netlist`` runs the reset check from unknown values and two tests
       of the main path on the synthesized top. The rest of the top-level
       tests were not run on a netlist, because the netlist simulates at
       about 1.5 to 2 cycles a second.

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
     - default build: -27.0 ps on the layout estimate (2,527 ps, 396 MHz),
       -89.6 ps with ideal clocks, TNS -7.0 ns over 257 endpoints. The run
       before the last normalization change gave +2.0 ps and -48.9 ps over 21
       endpoints. Before this attempt: -889 ps and -997 ps.
     - 2,500 ps
     - Second attempt on the merged design. The remaining failing
       endpoints are the reduction's fill flags into the node-result queue
       entries (about 42 levels), the index streamer's allocation pointer
       into its read flags, and in the other run the walker's start path
       (context select of the started job, then the first and final
       row-pointer addresses, two 48-bit adds, into the request line). The
       edge-beat join, the index-stall counter, unpack's row counting,
       normalization's multipliers and reciprocal, the reorder retire
       select, the cache fill pick, gather's line walk and the fit check's
       multiply were restructured and now meet. Results move by about 50
       ps between runs of the synthesis tool.
   * - layout passes at both corners (``make pnr``)
     - neighbor reorder: worst hold slack -107.9 ps at the write-data pins of
       the fakeregfile_128x64 macros after global routing and 27,054 hold
       buffers, worst setup +48.1 ps; not detail-routed
     - no negative slack, every net routed, no DRC violation
     - One attempt. The clock tree reached 428 to 784 ps of latency with
       356 ps of skew over 21 levels. A second attempt would lower the
       utilization or density for this unit to give the hold buffers room.
       The feature-cache bank passes.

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
   * - unit port paths
     - Synthesized alone against the 600 ps port budget, a few port paths
       miss: unpack's retire input into its queue (-81 ps), the reduction's
       group input into the node-result queue (-232 ps), the walker's context
       input (-62 ps). The reduction's group ready and the index streamer's
       item ready are combinational from their inputs. In the full design
       these ports are driven from registers, and only the reduction's queue
       path remains among the failing endpoints.
   * - timing by structure
     - Several adders are written as prefix or carry-select adders in the RTL
       (normalization's multipliers, gather's row address, writeback's
       counters), because synthesis otherwise builds ripple chains once its
       own estimate is met. Small equivalent rewrites of gather issue moved
       one path by 145 ps.
   * - simulation-only invariants of the timing changes
     - The index streamer compares a looked-up line with the allocation
       frontier on 8 bits, which holds only while a line is at most 64 lines
       behind and one ahead. The counter halves assume that the lower-half
       wrap flag agrees with the count. Both are checked by assertions in
       simulation and are not proved. The counter carry is tested by setting
       the counter flops from the testbench.
   * - normalization area and file size
     - The multipliers' plain AND-array rows added 7% to normalization's
       area. ``abx_norm_pack.sv`` still holds about 700 lines, past the
       600-line guide.
   * - abort inside a chunk
     - Normalization takes an abort only between chunks. A job aborted while
       a chunk's partials are being read finishes that chunk's reads, so one
       more output entry of the aborted job can reach writeback. Before this
       rule a chunk cut after its even partial left the partial held in the
       pairing stages, which the pairing assertions caught in
       ``top_errors`` test_abort.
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
       prints the stall share on 300-node max-pooling jobs: 9.6% of cycles at
       average degree 8 and 25.6% at degree 5, with 3.39 and 2.70 edges per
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
       low-degree pooling, the abort-with-reads-held runs and the RTL reset
       check from unknown values are registered on the simulator only.
   * - package functions not in coverage
     - The Verilator builds make only the testbench top and three named
       signals public to the VPI, which cut the top's build from about an
       hour to a quarter of an hour. Without whole-design access Verilator
       folds the package's functions into their callers and records no line
       or branch of ``abx_pkg.sv`` (42 lines and 18 branches in a
       ``top_ops`` run before the change, 34 and 9 of them hit).
   * - waived loop-bound mutant
     - Row m023 of the mutation table (deliberate test bugs) lets unpack's
       beat loop run one pass past the last lane, which writes only outside
       the array. Its unit test failed on the mutated copy in two runs and
       passed in a later one, so the row is waived rather than counted as
       killed or equivalent.
   * - layout constraints and models
     - Unit port delays are relative to the ideal clock at the port, while
       the unit's flops see 300 to 800 ps of clock-tree latency, so input
       hold and output setup are pessimistic and input setup and output hold
       optimistic. The fakeram7 and fakeregfile macros have one Liberty model,
       used at both corners. Units are laid out alone, so paths between units
       are not checked in layout.
   * - equivalence scope
     - The layout equivalence check lets registers merge or duplicate, treats
       glitches on a best-effort basis and has no clock-crossing sign-off.
   * - netlist run memory
     - ``make netlist`` needs about 14 GB for the default build (10 GB for the
       cache-less build). On a shared machine the kernel ended several runs.
   * - register header check
     - ``make test-regs_header`` compares the header with the specification's
       register tables only, not the descriptor, completion-record, error or
       status encodings. The specification's SPLIT register says bits 31:6
       hold T, and the check reads T as the unshifted register value, which
       the reset value 0x800 fits.
