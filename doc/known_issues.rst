============
Known Issues
============

Each line names a feature not built, a rate limit, a check not run, a target
not met or a weakness found by review or probing, with its figure and reason. None of
them fails CI. The two runs that miss a target stay in the suite and are listed
in ``dv/known_failures.txt`` with the message that each must fail with.

Failing runs
============

No run is known to fail from wrong results or a hang. ``make
test-top_usecase_3_cached`` and ``make test-top_usecase_2_degree_5`` fail
because they miss a rate target (see Targets not met). The runs that wrote
mean rows wrong after an abort cut an INT8 mean job (``make
test-top_random_mix_abort_mean``, and ``make soak`` with seeds 3015 and 3026
of the default build and 3201 of ``cache32`` and ``slots128``) pass since
normalization takes an abort only as a node starts, and
``mean_after_int8_mean_abort`` of ``make test-unit_norm`` covers the case. A
mean node cut after its first chunk had left its degree reciprocal queued, so
every later mean node took the factor of the node before it. On the 128-slot
build, where the fault had fired ``FactorsOutnumberEntries``, seed 3201 now
runs its 51 jobs to the end in 65,877 cycles.

The two soak runs that lost the tail of a zero row while a job of another
ring was aborted (``make soak SOAK_BUILDS=nocache SOAK_SEEDS=1009`` and
``make soak SOAK_BUILDS=default SOAK_SEEDS=1013 SOAK_START_SEED=1``) pass
since normalization clears its row skip at every row start, and
``zero_rows_whole_beside_abort`` of ``make test-unit_norm`` covers the case.

Features not built
==================

Every feature of the specification is built, neighbor sampling and SAMPLE
jobs included.

Rate limits
===========

The write port takes one 64-byte line per cycle, so at most four 16-byte
output rows (8 BF16 elements) or two 32-byte rows leave per cycle
(Abbeyleix-GNN Architecture, section Budgets). The first two items below
already reach that bound.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Limit and figure
   * - one-row blocks in shared sum groups
     - Sums, weighted sums and means of 8- and 16-lane rows share lane groups
       in aligned blocks of at least two rows, so a node or last group of
       one row takes two positions and 32-lane rows never share. Blocks of
       two already place four degree-1 nodes of 8-lane rows in a group at
       one group per cycle, the write port's four rows. Results are
       unaffected.
   * - several short rows per output piece
     - Normalization takes up to four node results per cycle (one half word,
       32 lanes), not eight, and only for jobs whose rows are exactly 8 or 16
       elements with 16 or 32-byte output rows, an output stride equal to
       the row size and a base that is a multiple of it. Mean nodes of degree
       1 to 8 with one partial take a table reciprocal and share entries as
       sums do. Mean nodes of higher degree leave one row per cycle, because
       the reciprocal unit forms one reciprocal per cycle, and so do other
       row shapes and degree-0 runs. An entry whose first row starts mid-line
       costs one extra piece. ``make test-unit_norm`` gives 4.00 mean rows
       per cycle on 8-element BF16 rows and 2.00 on FP32 (1.00 before).
   * - short-row rate at the top
     - Degree-1 nodes on 8-element FP32 rows reach 0.96 rows per cycle for
       sum and for mean when the rows hit in the cache
       (``make test-top_short_row_rates``), the same figure before the mean
       table, because the walker's row-pointer window and the index streamer
       set the rate there.
   * - weighted sampled sums
     - A weighted sum of a sampled job leaves the sampler at one pick per
       beat, one pick per cycle, against two for the other ops. Two per
       cycle would need four line store word reads per cycle, which doubles
       the line data RAM and the lookups. No stated target needs the rate.
       At fanout 10 over Poisson degree 16 the sampler passes on 1.00
       picks per cycle (``make test-top_sampling_limits``).
   * - sampled nodes with few picks
     - Sampled sums at fanout 10 over Poisson degree 4, where most nodes
       have fewer edges than the fanout, pass on 1.13 picks (0.30 rows) per
       cycle. One Threefry block of two picks per cycle would allow 1.75,
       and unsampled sums over nodes drawn the same way reach 2.83 edges
       (0.71 rows) per cycle.
       The documents give no reason (``make test-top_sampling_limits``).
   * - sampled means with few picks
     - Sampled means over nodes drawn as in the previous item pass on 0.75
       picks (0.17 rows) per cycle, two thirds of the rate of the sums,
       while unsampled means reach 2.71 edges (0.68 rows) per cycle.
       The documents give no reason (``make test-top_sampling_limits``).
   * - picks above the fanout
     - The generator forms one block of two picks per cycle. Nodes of
       degree 11 to 13 at fanout 10 without replacement reach 1.99 picks
       per cycle with 1.06 Floyd replacements per cycle, so a replacement
       costs no cycle (``make test-top_sampling_limits``).
   * - SAMPLE jobs of many picks
     - A list record carries at most two picks and gather issue takes one
       SAMPLE beat per cycle, so a row of 64 picks takes at least 32
       cycles. Fanout 10 over Poisson degree 16 gives 1.91 picks (0.19
       rows) per cycle, and fanout 64 over degrees 65 to 80 gives 1.87
       picks (0.030 rows) per cycle (``make test-top_sampling_limits``).
   * - SAMPLE jobs at fanout 1
     - Fanout 1 over Poisson degree 16 writes 0.47 rows per cycle, one pick
       each, where one block per node would allow one row per cycle. The
       documents give no reason (``make test-top_sampling_limits``).
   * - degree-0 rows of SAMPLE jobs
     - A SAMPLE job of degree-0 nodes alone writes 0.99 rows per cycle at
       fanout 10, because the row former sends one piece per cycle and every
       row takes at least one piece (``make test-top_sampling_limits``).

Targets not met
===============

Two rate targets are missed on the RTL of release 1.1. Neither is fixed in
the RTL, because the design is laid out once for the release and each fix
would need a change outside the scope of that layout's mends. Each figure is
taken over a 20,000-cycle window at a fixed 150-cycle latency, at seeds 1, 2
and 3 (``ABX_SEED`` and ``SEED``), on Verilator.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Figure and reason
   * - use case 3 with cached jobs
     - Sum jobs of 80 nodes drawn at random from one R-MAT graph (a, b, c =
       0.57, 0.19, 0.19, 16,384 nodes, 262,144 edges) on 128-element BF16
       rows, cached, with port 1 disabled, keep the reduction tree busy on
       62.8%, 63.8% and 62.5% of cycles against the required 85%
       (``make test-top_usecase_3_cached``). Port 0 returns 0.99 lines and
       the cache 0.19 to 0.22 hits per cycle, and the jobs run at 0.31 edges
       per cycle. The tree is busy for 2.0 cycles per edge of four lines,
       because a cached job's two half chunks of a row often enter the tree
       in one cycle, and port 0 sets the rate. Bypassed jobs
       bring one line per cycle, and ``make test-top_usecase_3`` gives 94.8%.
   * - use case 2 at degree 5
     - Max pooling on 16-element BF16 rows with BF16 output, over a 64 KB
       table read into the cache first, in jobs of 300 nodes of degree 5,
       reaches 3.31, 3.31 and 3.30 edges per cycle against the required 3.5
       (``make test-top_usecase_2_degree_5``). INDEX_STALL counts 0.00%,
       0.17% and 0.04% of cycles, so the loss is not in the index streams,
       and the tree is busy on 83% of cycles. The loss lies at the job
       boundaries, about 44 in a window (see index streams at job boundaries
       of low-degree jobs under Rate limits), and in the 0.011 misses per
       cycle that the cache still counts after every row was read in. The
       same degree-5 jobs over use case 2's 32 KB table reach 3.63 edges per
       cycle over a 6,000-cycle window
       (``make test-top_max_pooling_low_degrees``). At Poisson degree 8 the
       64 KB table gives 3.63, 3.63 and 3.64
       (``make test-top_usecase_2_degree_8``).

Every other target of the specification is met on the RTL of release 1.1:
both builds meet 400 MHz on the layout estimate and with ideal clocks
(``make synth``), every unit passes every layout criterion (``make pnr``),
and a clean ``.ci/run`` took 24 min 48 s against the half-hour aim.

Checks not run
==============

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason and effect
   * - simulator runs of the runs moved to Verilator
     - CI makes twenty-six long runs of the default build on Verilator
       alone to save processor time, so their tests are not run in four states there
       and an X reaching their checks would go unseen. ``make
       test-sim-extra`` makes their simulator runs. On the RTL of release
       1.1 (``0fbb58e``) the twenty-three runs of that time passed on the
       simulator (``make test-sim-extra``) and on Verilator (``make
       test-NAME SIM=verilator``), 26 tests on each, with the same figures
       and the same simulated end time of every test. The three runs added
       since (``top_usecase_3_cached``, ``top_usecase_2_degree_5`` and
       ``top_usecase_2_degree_8``) were not run on the simulator.
   * - synthesis runs before the timing fixes
     - The first synthesis of the default build with the sampler
       (``make synth-default``, on an RTL with four-entry cache bank queues)
       missed the clock by 125.4 ps with ideal clocks, at 301 endpoints, all
       in the sampler: the pick queue head to the line store's reference
       counts, the Threefry injection stages (-40.6 ps) and the first
       multiply stage (-25.0 ps). A cache-less run after those fixes missed
       by 20.7 ps from the pick queue head to the line data RAM's read row,
       and the next by 39.8 ps into the multiplicand (beside -55.0 ps on
       gather issue's port queue, which the sampling work did not change and
       which met in the other runs). The line releases, key words, products,
       head reads and pick steps are now registered, and the runs of the
       landing before SAMPLE jobs met the clock in both builds. With SAMPLE
       jobs, runs missed with ideal clocks by 13.9 ps in gather issue's
       address stage, by 4.3 ps into the sampler's first multiply stage, by
       94.0 ps from the sampler's pick queue head to its RAM count and by
       up to 18.6 ps on the key selection of the Threefry injection stages,
       beside swings of some tens of ps on unchanged paths (a command
       processor ring's fetch moved from +18.5 ps to -16.8 ps between two
       runs of the cache-less build). Each was fixed in the RTL, and the
       runs of release 1.1 meet 400 MHz in both timings in both builds (see
       the README).
   * - sampler pick path proof scope
     - The proof that every pick leaves the sampler once and in order
       (``make formal``, run ``sampler_picks``) is unbounded by k-induction
       with aborts, but at 4 lines and a 4-entry pick queue, which is built
       in flops. The run ``pick_queue`` proves the built 256-entry queue, a
       RAM behind two output registers, on its own. That queue can hold
       entries while it shows no head, which the queue in flops never does,
       so no proof covers the pick path with that timing. With a 35-entry
       queue, the smallest built as a RAM, the induction step of the pick
       path harness had not finished after 25 minutes. The pick path
       proof shows that no pick leaves out of order, twice or in another
       pick's place, and not that every pick leaves in the end. Picks of a
       job that is aborted while they are in the unit are not followed, and
       the proof does not look at the index and weight words in the lanes.
       The checker ``abx_sampler_sva`` checks the order in every simulation
       of the sampler, and its unit tests check the words.
   * - netlist runs beyond four tests
     - ``make netlist`` runs the reset check from unknown values, the
       register reset values, an FP32 sum and a sampled FP32 sum at fanout 4
       on the synthesized top of each build. The rest of the top-level tests
       were not run on a netlist, because the netlist simulates at about 1.5
       to 2.1 cycles a second. Both jobs read their features around the
       cache, so the cache's netlist runs only through reset and idle.
   * - use case 4 against the FP32 weights
     - An INT8 weighted sum multiplies by each weight rounded to 16-bit fixed
       point, so ``top_usecase_4`` holds the scaled output to 1 ulp of the
       value with the rounded weights. Against the FP32 GCN weights
       themselves its FP32 outputs lie a median of 447 and 437 ulp away at
       wfrac 14 and 15 and 2,040 ulp at wfrac 12, within the bound that the
       weight rounding sets, and its BF16 outputs 0.4 ulp
       (``make test-top_usecase_4``, ``MEASURE`` lines).
   * - 100,000-edge hub on 1,024-element rows
     - Design review DR-7 asks for this hub at 16 slots. Its 1.6 million
       chunks take as many cycles in the reduction tree, hours in the
       simulator, so ``top_review_long_row_hub_slots16`` runs a 1,100-edge
       hub in 18 segments instead, and ``top_control_slots16`` the
       100,000-edge hub on 8-element rows.
   * - prefetch counters against the model
     - Design review DR-8 asks for P, A, alpha, B, beta, D and delta equal to
       the model's. The specification (Counters) makes them timing counts,
       so the model does not predict them, and the tests compare only N with
       the model and check the others through the identities.
   * - sampling rate limits
     - ``top_sampling_limits`` holds the picks passed on per cycle to the
       ceilings that the architecture states (two, and one for a weighted
       sum) and the other figures to no target, because the specification
       sets none. Row ceilings are not checked, because ROWS counts a row at
       the write response of its burst, so a window can take in a burst of
       rows at once (0.48 rows against 0.47 picks per cycle at fanout 1).
       The figures come from one seed and a fixed 150-cycle latency. The
       run goes on Verilator alone and was run once on the simulator, which
       gave the same figures.

Weaknesses
==========

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Description
   * - CI run time
     - CI is bound by processor time, and the machine's speed varies by
       about half between runs. A clean ``.ci/run`` of release 1.1 took
       24 min 48 s and 8,433 s of processor time, while one of the RTL with
       SAMPLE jobs took 51 min 47 s and 23,438 s before twenty-three long
       runs of the default build moved to Verilator alone. Those runs took
       2,048 s on the simulator and 689 s on Verilator when measured one by
       one, so a run on a machine as slow as that one would still exceed
       the half-hour aim. The next step would be to drop the simulator runs
       of the 46 top-level entries of the default build that run on both
       simulators, which are kept so that those tests also run in four
       states.
   * - area
     - The reorder's output buffer (12,240 bits) and unpack's input queue
       (12,720 bits) are flops, the filled max and min groups add about
       14,000 flops in unpack and the reduction, the delay of block sums for
       shared sum groups adds 10,240 flops in the reduction, and the cache
       tags (69,632 bits) and the MSHR line data (32,768 bits) are flop
       arrays. In each cache bank the tags are 8,704 and the line data 4,096
       of its 17,149 flops (``make pnr-syn-feature_cache_bank``). The
       reasons are given under Storage in Abbeyleix-GNN Architecture. The reduction's group skid buffer and registered result
       pushes added about 9,000 flops (90,168 to 99,199 when the reduction
       was still synthesized alone as one unit). Unpack's input register (6,257 bits) and
       its placement at all eight free rows took unpack alone from 20,234
       to 26,443 flops and from 23,388 to 26,010 um2
       (``make pnr-syn-unpack``).
   * - sampler line store
     - The sampler keeps a line only while a queued pick uses it, so a pick
       hits only a line that an earlier pick still holds, and a line whose
       picks have all left is read again. Most repeats therefore count as
       merges rather than hits (a unit run with S2's settings counted 0 hits
       and 7,513 merges).
   * - sampler tag array
     - The line store's 128 line addresses (5,376 bits) are flops, above
       the 4,096 bits up to which arrays may be flops, because an
       associative store is compared in parallel on every lookup and cannot
       be a one-read macro.
   * - read manager grant
     - A read manager offers ready to one client per cycle, chosen from the
       clients' valid inputs of the cycle before, so a request waits one
       cycle more when its client was not valid then or the grant is with
       another client. A lone client gets 1.00 requests per cycle and two
       clients 0.50 each (``make test-unit_rd_mgr_feat192``).
   * - INVALID descriptors during an invalidate
     - While a cache invalidate is pending or running, only bypassed jobs
       are dispatched. The command processor takes an INVALID descriptor's
       raw bypass flag for this, so an INVALID descriptor without bypass
       waits for the invalidate to end although it reads no feature. The
       specification leaves the case open.
   * - STATUS.idle and requests not yet accepted
     - STATUS.idle waits for the descriptor request held in the command
       processor and for every read accepted by a read manager. A request
       that the walker, the index streamer or the sampler holds valid but
       not yet accepted belongs to a job in flight by their design, but no
       assertion checks that none is held once every job has completed.
   * - flagged descriptors checked before selection
     - A descriptor at RING_HEAD with invalidate set, or with fence set
       while a job of its ring is in flight, is passed through the
       descriptor check once before its ring can be selected, and no ring
       dispatches while the head is read and passes through the check's
       pipeline.
   * - slot table write registered twice
     - The walker registers its slot table write, and the reorder registers
       it again at its border. One of the two registers could go.
   * - synthesis timing models
     - The synthesis tool's layout estimate and its ideal-clock timing of one
       netlist differed by up to 250 ps until a 5% derate was added. Two
       runs on one RTL give the same figures, but small rewrites of the RTL
       that keep its logic move paths by up to about 100 ps. The
       normalization fix of one AND term moved the default build's margin
       with ideal clocks from +57.1 to +25.6 ps (+93.0 to +96.0 ps on the
       estimate), so these margins may not survive an unrelated change
       (``make synth``). A fix in the sampler alone moved the cache-less
       build's command processor path from +18.5 to -16.8 ps. With the
       same sampler RTL, the cache-less build's sampler lookup path missed
       the estimate by 11 ps in one run and met it by 74 ps in the next,
       whose margin with ideal clocks is only +3.1 ps on that path.
   * - reset timing exception
     - The constraints do not time asynchronous clear pins, because the reset
       net is unbuffered before placement. Layout must drop this exception
       once the reset net is buffered.
   * - unit port paths
     - Synthesized alone (``make pnr-syn-UNIT``), no unit has a path from an
       input straight to an output. With ideal clocks, four units miss on
       paths from input ports to registers: the sampler by 140.2 ps
       (``job_ctx_i``), gather issue by 87.4 ps (``job_ctx_i``), writeback by
       67.7 ps (``m_axi_bresp_i``) and the index streamer by 26.3 ps
       (``item_i``). Each of them meets setup after layout.
   * - timing by structure
     - Several adders are written as prefix or carry-select adders in the RTL
       (the split multipliers of normalization and the reduction tree, the
       lanes' integer sum and compare, writeback's counters), because
       synthesis otherwise builds ripple chains once its own estimate is met.
       Gather's row address is instead split at bit 24 into sums short
       enough to meet the clock as ripple chains. A prefix adder written out
       as gates was rebuilt as a ripple chain as well. Small equivalent
       rewrites of gather issue moved one path by 145 ps.
   * - simulation-only invariants of the timing changes
     - The index streamer compares a looked-up line, the prefetch target and
       the run-ahead limit with the allocation frontier on 8 bits, which
       holds only while they are at most 64 lines apart, and its job-end
       check assumes that only a pending miss can still allocate once a job
       end is looked up. The walker's copy of a started job's pointer fields
       assumes that a context does not change while its job runs. The
       counter halves assume that the lower-half wrap flag agrees with the
       count. The registered copies of the job context in writeback and
       normalization assume that a context is written at least one cycle
       before its job starts and does not change while the job is in the
       unit. All are checked by assertions in simulation and are not
       proved. The counter carry is tested by setting
       the counter flops from the testbench.
   * - normalization area
     - The multipliers' plain AND-array rows added 7% to normalization's
       area. The per-unit factor multipliers of the small-degree reciprocal
       table add 7,668 cells and 1,147 flops, 1.6% of the unit's area
       (``make pnr-syn-norm_pack``).
   * - short-row rate run time
     - ``top_short_row_rates`` now also measures degree-1 mean. On a machine
       at a load average of about 40 the run passed its 3,000 s limit. Its
       degree-1 figures depend on their order in the run, because the first
       measure warms the cache (0.74 rows per cycle cold against 0.96 warm).
   * - abort inside a node
     - Normalization takes an abort only as a node starts. A job aborted
       while a node's chunks are being read finishes that node's reads, so
       up to 32 more output entries of the aborted job can reach writeback,
       which starts no burst of an aborted job. A chunk cut after its even
       partial left the partial held in the pairing stages, which the
       pairing assertions caught in ``top_errors`` test_abort, and a mean
       node cut after its first chunk left its factor queued (see Failing
       runs).
   * - odd partial counts on long rows
     - A chunk of more than 32 lanes with an odd number of partials in use
       takes one cycle more than its reads in normalization.
   * - cache banks held during a port-1 change
     - While a change of the port-1 setting waits for its drain point, a
       cache bank whose stage 3 holds a read that would change port takes no
       further lookup, hits included, and its fill writes wait, until the
       switch. Results are unaffected (design review R3-6). The architecture
       (Port-1 change) bounds the wait by the giving port's drain, and when
       port 1 is enabled by issue stopping behind the held read.
       ``top_review_port1_fills`` runs the case, but which bank stops is not
       visible at the ports.
   * - port-1 bound not reached
     - The architecture (Port-1 change) counts 14 reads committed to port 1
       after a disabling write, 8 of them presented by the banks, and the
       RTL forms the hold in the first BVALID cycle of the write, the last
       cycle that the bound allows (design review R3-5).
       ``top_review_port1_bound`` saw at most 10 transfers and
       ``top_review_port1_bound_nocache`` exactly the 6 allowed, so the case
       of all eight banks presenting at once was not reached.
   * - aborted job's index reads
     - After an abort takes effect, an aborted job can still issue up to 6
       index or weight reads per stream (10 per job) for lines its streams
       took before the abort. The bound is specified and tested, but the
       queues are not flushed.
   * - index streams at job boundaries of low-degree jobs
     - The walker's 16-line row-pointer window lets the next job's edge
       range out once 208 to 223 nodes of the current job are left, so jobs
       of lower degree than about 3 to 5 still lose part of a round trip at
       each boundary (design review R3-4 gives the earlier 8-line count).
       ``make test-top_max_pooling_low_degrees`` prints the stall share on
       300-node max-pooling jobs: 0.0% of cycles at average degree 8 and
       2.6% at degree 5, with 3.70 and 3.79 edges per cycle on the
       simulator (1.6% with 3.56 and 3.67 edges per cycle before each cache
       bank queue took a fifth entry). A 32-line
       window measured 0.99 degree-1 rows per cycle in a scratch copy, at
       three times the walker's flops, and is not built.
   * - edge beats of short nodes
     - A beat holds at most two slots, and an item that finds the beat
       generator empty is not joined to the next one, so nodes of one to
       three edges still leave lanes empty (2.2 to 2.7 edges per beat at mean
       degree 3). At Poisson degree 16 beats carry 4.0 edges.
   * - edge beats with unequal line phases
     - The beat rule for index and weight arrays at different line offsets
       is given in the architecture (design review R3-11), but beats are not
       visible at the ports. ``top_review_line_phase_rate`` compares only
       edges per cycle (3.83 to 3.86 against 3.86 with equal phases), and the
       first-beat rule is not checked.
   * - node-result queue burst
     - ``top_node_result_burst`` drives 1,500 degree-1 max and min nodes on
       8- and 16-element rows with the write port held for 800 to 1,200
       cycles at a time and passes bit-exact on both simulators (design
       review R3-7). That the queue reached its admission limit is inferred
       from the edge stream stopping in 9 of 14 probed holds, because no port
       shows the queue's level.
   * - formal proofs of the reorder buffer and the cache bank
     - Bounded, because abc pdr did not converge on the earlier harnesses
       and k-induction would need invariants on the array contents. The
       reorder buffer is proved to 8 cycles for order, single retirement and
       the write-to-release bound, and to 7 for line data and slot facts.
       The bank is proved to 12 cycles for merging, errored fills, release,
       answers and invalidate, and to 11 for line data (``make formal``).
       No run reaches a full wrap of its harness's queues and tables. The
       cover search of ``make formal-cover`` found no reorder entry reused
       and popped and no slot reused within 9 cycles, an MSHR first reused
       at cycle 13, a hit after a clear at 14 and no eviction within 24.
       A fault that needs a longer trace is not found by the proofs. The
       checkers bound into both units check the same properties in every
       simulation of them.
   * - formal harness coverage
     - The read manager is proved unbounded at 8 IDs with 1-bit addresses
       and destinations, with two clients and with the descriptor port's
       five. At 16 IDs the induction step did not finish within five
       minutes. Its induction invariants run only in the proof, and no run
       proves that a waiting request is taken, which the unit tests measure
       (see read manager grant). The reorder harness checks one bit of each
       line and of the slot facts, and the bank harness two bits of line
       data for the picked request.
   * - reorder checker on a planted fault
     - A planted fault that takes a line's data from the next reorder bank
       was caught by the unit test's own data check, while the reorder's
       bound checker stayed silent. Why the checker missed it was not
       examined.
   * - cover search run time
     - ``make formal-cover`` does not finish in practice. Its searches were
       stopped after 20 to 40 minutes each. On the RTL with registered unit
       boundaries the reorder's search was stopped after 68 minutes at step
       11 of 16 with no cover reached, and the bank's after an hour with 3
       of 4 covers reached (eviction still open). The pick path's cover
       task alone finishes, in about 45 seconds.
   * - coverage of the reduction
     - 83% of the reduction tree's branches and 91% of the reduction's are
       hit, because Verilator counts no hits in their identity-value
       functions. Abort in mid-hub and
       hub split are hit only a few times. Code that only the parameter-end
       builds elaborate runs on the simulator alone and is not counted.
   * - parameter-end runs on one simulator
     - Runs of a build other than the default (the parameter ends of
       ``top_main``, ``top_ops`` and ``top_perf``, the random mixes at every
       parameter end, ``top_control_slots16``, ``top_short_rows_slots16`` and
       ``top_review_port1_bound_nocache``) run on the simulator only, because
       each parameter set would need its own Verilator build of the top,
       which costs about as much processor time (405 to 923 s measured) as
       moving the set's runs would save.
       Code that only those builds elaborate is not in the coverage figures.
   * - package functions not in coverage
     - The Verilator builds make only the testbench top and three named
       signals public to the VPI, which cut the top's build from about an
       hour to a quarter of an hour. Without whole-design access Verilator
       folds the package's functions into their callers and records no line
       or branch of ``abx_pkg.sv`` (42 lines and 18 branches in a
       ``top_ops`` run before the change, 34 and 9 of them hit).
   * - waived mutants
     - Rows m023 and m015 of the mutation table (deliberate test bugs) let a
       loop run one pass past the end of an array. In m023 the extra pass of
       unpack's beat loop writes only outside the array, and its unit test
       failed on the mutated copy in two runs and passed in a later one. In
       m015 the extra pass reads the MSHR state one entry past its end,
       which the language leaves unknown, and ``unit_feature_cache`` kills it
       on Verilator but not on the four-state simulator. Both outcomes follow
       the simulator, so both rows are waived. An eqy proof of m023 proved 61
       of its 62 partitions with the SAT strategy (see the next line), and
       one of m015 by k-induction 71 of 72, each stopped with one partition
       unfinished.
   * - mutants not proved
     - Rows m032, m036 and m037 survive their tests and have no sound proof,
       so they are recorded as unproved and counted apart by the check.
       m032 and m037 change the reset values of the walker's ``c_node_q``
       and ``c_tag_q``, which the walk reloads before any state reads them,
       and m036 the default of gather issue's ``decide_lane`` in lanes that
       the walk never reads. The earlier proofs of these rows and of m015,
       m019, m020, m025, m027 and m036 used eqy's SAT strategy, whose
       constraints contradict each other at the first step of any partition
       that holds a register, so such a partition passed whatever it held
       (a fault written into the reduction tree's input register was
       "proved" that way). m019, m020, m025 and m027 have since been proved
       by k-induction. By k-induction, m036 fails on ``s_lane_q``, which
       registers the unread lanes, from states that the walk never reaches,
       and the walker rows were stopped after 10 minutes with 3 of 108 and
       5 of 196 partitions proved. Rows m040, m048 and m050 of neighbor
       sampling are unproved as well. m040 changes ``edge_num`` on the
       sampler's beats without picks, where no rule fixes it. m048 changes
       the reset value of the ring's ``mark_q``, which reaches the ring's
       ``ext_mark_o`` only where the descriptor check ignores it. m050
       changes the pick count of a walker node item of degree 0, which is
       never formed. Each proof by k-induction fails on the mutated register
       or net, because the difference reaches the module's pins or starts
       from a free input.
   * - layout constraints and models
     - Unit ports are timed from the clock's arrival at one flop of the
       unit, which stands for every neighbour on the same tree. Skew between
       that flop and the rest of the unit is not budgeted. Before the clock
       tree is built, input delays count from the clock edge rather than the
       ideal latency, so placement times input paths more loosely by
       ``PNR_CLOCK_LATENCY``, and only the timing after the tree counts.
       The fakeram7 and fakeregfile macros have one Liberty model, used at
       both corners (a 50 ps hold time at the fakeregfile write pins). The
       flow repairs hold after global routing but not after detailed
       routing. Units are laid out alone, so paths between units are checked
       only through the port budgets, and the 20 ps allowed for skew between
       the clock trees of neighbouring units is not checked.
   * - layout flow settings
     - The reorder keeps its clock pin, tree settings, macro fence and macro
       pin access, and its 12,137 ports fill about 90% of the pin slots of
       its die at 2-track spacing. Unpack (12,359 ports) is laid out at 30%
       utilization, the cache core (16,327 ports) at 20% with a pin on every
       track and the reduction core (14,980 ports) at 40%, because their
       ports do not fit the edges of a die at 45%. The sampler takes the
       reorder's macro pin access and 4 um halo, because the pins of its
       fakeregfile_128x64 macros left 1,394 router violations under the
       common settings. The cache core and the reduction core repair hold to
       margins of 10 ps and 50 ps, because detailed routing takes hold slack
       from their input paths after the last hold repair. The
       reduction core's 72,021 hold buffers are 17.5% of its cells, because
       its input paths from the reduction tree lose up to about 40 ps of
       hold slack in detailed routing, and the flow repairs hold only
       before it.
   * - pre-tree clock latency of the units
     - ``PNR_CLOCK_LATENCY`` in ``pnr/pnr.mk`` was set from earlier layout
       runs and now differs from the built trees by up to about 300 ps (the
       descriptor read manager's 400 ps against a tree of 86 to 113 ps at
       WC). The sampler starts from the default 400 ps, and its tree
       reached 136 to 443 ps at WC. The figure shapes placement only, but
       placement times such a unit's input paths less exactly than it
       could.
   * - hold margins at the ports
     - The worst hold slacks of several units are thin: 0.9 ps in the
       command processor and 3.8 ps in the feature read manager at WC, and
       2.6 ps in the cache core, 7.9 ps in the feature read manager and
       9.6 ps in normalization at BC (``make pnr-UNIT``).
       The clock tree of most units spreads by 23 to 72 ps at WC. In the
       index streamer, the sampler and normalization it spreads by 200 to
       303 ps, from the clock pins of macros near the root to the latest
       flop. The ports are timed from one flop, so these margins depend on
       the flop that the timer takes as reference.
   * - unit synthesis summary
     - ``syn/report.py`` reads the top's synthesis only. On a unit's
       synthesis (``make pnr-syn-UNIT``) it stops at the port paths' input
       delay lines, so unit slacks are read from the timing reports.
   * - random mixes
     - CI's random-mix runs use one fixed seed per build and end in 58
       to 175 s on the simulator. ``make soak`` runs the mix outside CI
       over many seeds, four times longer and with failing jobs and
       aborts (see Soak runs in Abbeyleix-GNN Verification). It found
       the failing runs above and no hang. The mix still leaves out
       write errors on rows and completion records, reset under traffic,
       CTRL invalidate and port-1 changes, a completion ring held full,
       a failed feature line shared by several jobs, aborts of two rings
       at once, and hubs above the job budget of about 1,500 feature line
       requests.
   * - use case 1 rate
     - The beats-per-cycle figure counts feature read bursts, which equals
       beats only because every feature read is one beat.
   * - equivalence scope
     - The layout equivalence check lets registers merge or duplicate, treats
       glitches on a best-effort basis and has no clock-crossing sign-off.
   * - netlist run memory
     - The runs of release 1.1 peaked at 16.4 GiB in the default build's
       ``make netlist`` and at 17.1 GiB in the cache-less build's. On a
       shared machine the kernel ended several runs of earlier netlists.
   * - register header check
     - ``make test-regs_header`` compares the header with the specification's
       register tables, word 0 of the descriptor, the descriptor extension,
       the check bits and the completion record's mask, but not the other
       descriptor and completion-record fields or the error and status
       encodings.
   * - small-node rate
     - Degree-1 nodes on 8-element FP32 rows reach 0.36 rows per cycle when
       every row misses, because 64 destination slots each live one memory
       round trip plus about 18 cycles, and 0.81 when every row hits, where
       the walker's row-pointer window and the index streamer hold the rate
       (``make test-top_node_rate``). The shared sum groups and the shared
       output pieces showed no rate gain at the top before the window was
       deepened (``make test-top_short_row_rates``), only in their unit
       tests.
   * - shared-group checks
     - Which grouping the design used for shared sum groups is printed from
       the tree-busy counter beside the model's group counts, not asserted.
       The SLVERR case in a shared group has the failing line read by the
       failing edge alone, so a fill error reaching other jobs is not covered
       there.
   * - index streamer record order
     - A job end or node that reaches the index streamer before its stream
       record waits for it. ``top_stream_records_busy`` dispatches jobs with
       no nodes and jobs of degree-0 nodes while three other jobs in flight
       wait for held index lines, and passes on both simulators. Whether a
       job end arrived before its record is not visible at the ports, so
       only the unit test ``empty_job_end_before_record`` checks that order.
   * - random start on the simulator
     - ``top_random_start`` relies on the simulator's random two-state start,
       which the simulator calls a trial in this release.
   * - reset check on Verilator
     - ``top_reset_x`` on Verilator starts from random flop values, not
       unknown ones, so it checks only the idle levels out of reset.
   * - review of the sampling RTL: path margins
     - A read of the sampling units' RTL before release 1.1 (no run) named
       three paths with little margin, which met 400 MHz in the release's
       synthesis. Gather issue's walk runs from its cursor through the
       four-lane issue chain to the pop of its beat queue in one cycle, beside
       a 42-bit address add into the port queue; a registered next beat and a
       precomputed upper-line increment would shorten it. The sampler's
       job-end test ANDs 128 tag compares for each of the four tags into the
       pick queue head's go signal once per cycle, although it is needed once
       per job; a pending-line counter per tag would replace it. The line
       store's lookup compares the job tag as well as the line, which looks
       redundant because every job end clears the store's live bits, but
       was not proved so.
   * - review of the sampling RTL: area
     - The same read found logic wider than its rate. The Threefry key words
       of the four jobs (1,024 flops and 20 adders) are formed every cycle
       from seeds that change once per job. About 3,100 flops of block
       metadata travel through all 32 generator stages, where a fixed-latency
       RAM queue would do. The walker's opener reads two words per job
       through a second full read multiplexer of the 8,192-bit pointer
       window. Dispatch takes a job at most every seven cycles, which no
       target needs faster. None was changed, because each would need the
       release's synthesis and layouts again.
   * - review of the sampling RTL: dead logic and naming
     - The walker's event output is tied to zero yet still wired into the
       top's event sum, one multiplexer in gather issue selects between the
       constants 1 and 0, two package constants are unused, and the
       reorder's entry kind takes two bits for two values. Some registers
       lack the ``_q`` suffix (the Threefry pipeline, the degree reciprocal's
       delay line, registered outputs), a few shared types are declared
       outside the packages or packed by concatenation in writeback, and
       some assertion-only state in the walker and the reorder stands
       outside the simulation-only guards (synthesis removes it). The top
       holds 724 lines of logic, nearly all ports and instance connections;
       the walker holds 584 and writeback 550.
   * - review of the sampling RTL: checks not added
     - The two BF16 converters have no clock or reset, so they carry only
       immediate checks on known inputs and no assertion macro. The event
       check at the top (``EventFieldsShared``) compares values, so two
       units that set different bits of one count field in the same cycle
       would pass it.
   * - mutant outcomes by simulator
     - CI applies the mutation table on the simulator. On Verilator the
       testbench also kills m040 (listed as unproved) and m042 (proved
       equivalent), whose extra loop pass writes outside its array, which
       Verilator and the simulator treat differently. The table records the
       simulator's outcome.
   * - CI time
     - A clean ``.ci/run`` of release 1.0 took 15 min 55 s on an idle
       8-core machine, within the aim of half an hour, using 7,341 s of
       processor time. On an 8-core machine loaded with other work the same
       run took 46 min 36 s and 20,583 s of processor time, more than the
       14,400 s that 8 cores give in half an hour, of which 14,046 s went to
       the 126 runs on the simulator. Its longest single run,
       ``top_control_slots16_part1`` (the 100,000-edge hub), took 1,129 s
       there.
   * - proofs of the mutation table in CI
     - A sound proof of an equivalent row takes 2.5 to about 25 minutes on a
       shared machine, so ``make ci`` runs the test of every row but takes
       the proofs from the table's status, which ``make mutants`` proves
       again. A change to a proved row's module therefore leaves its status
       standing in CI until ``make mutants`` is run.
