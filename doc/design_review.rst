=============
Design Review
=============

The architecture was reviewed before design work by working concrete cases
through it step by step, among them operations that meet on the same state,
full queues, and errors and resets in mid-operation, and by recomputing its
budgets. Every case
below failed on the plan as first written and was fixed in the plan before
the RTL. A second review of the revised plan added the cases R2-1 to R2-6.
A third review, of later changes to the architecture (the walker's early
edge ranges, the port-1 hold of the cache, filled max and min groups,
normalization sized to the write port and edge beats spanning two slots),
added R3-1 to R3-11. The last column names the run that covers each case,
followed by its tests, or says why none does. A run named NAME is started
with ``make test-NAME``, and the other runs by the make target given.

Findings
========

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 35 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - With 16 slots, a 100,000-edge hub in 49 segments is aborted after
       segment 15. No last segment ever arrives, so the node and the job
       never close and every later completion waits.
     - high
     - Every job ends with a job-end marker. On abort the walker issues one
       closing marker that ends any open node and the job.
     - top_control_slots16 ``test_abort_hub_100k_segments`` (16 slots);
       top_review_abort_hub ``test_abort_hub_past_slot_count`` (64 slots, a
       hub of 94 segments aborted after its 17th, then a job posted on
       another ring); top_errors ``test_abort_split_hub`` (64 slots, accepts
       either status)
   * - DR-2
     - A fill answered SLVERR wrote data and tag. A later job on another ring
       hit the line and completed OK with wrong rows.
     - high
     - An errored fill poisons its targets, releases the MSHR and never
       writes the tag.
     - top_control ``test_fill_error_not_installed``; unit_feature_cache
       ``test_c2_errored_fill_not_installed`` and
       ``test_c3_request_after_errored_fill``; the protocol models
       (``make model``)
   * - DR-3
     - Disabling port 1 with 150 odd-entry reads outstanding sent odd entries
       to port 0, and both ports returned into bank 1 in one cycle, losing a
       return.
     - high
     - A change of the port-1 enable takes effect at a drain point, shown in
       STATUS.port1_active.
     - top_control ``test_port1_toggle_bypassed`` and ``test_port1_toggle_cached``; unit_gather_issue ``port_one_toggle`` and ``port_one_toggle_cache_busy``; unit_feature_cache ``test_port1_change_with_reads_presented``
   * - DR-4
     - Two requests for one line in consecutive cycles both missed in
       stage 1 and took two MSHRs. A request that saw an MSHR could merge
       into it after its release.
     - high
     - Stage 2 sees the updates of later stages and fills. An MSHR is
       released only when no request that saw it is before its merge point.
       A request stalled on a full target list is replayed.
     - the protocol models (``make model``); unit_feature_cache
       ``test_c1_back_to_back_misses`` and ``test_c5_c6_full_target_list``;
       top_review_repeated_in_flight ``test_repeated_line_in_flight`` (one
       line named 8 and 11 times within a node and 5 times across two
       nodes while its fill is in flight, the cache counters and reads per
       line against the fetch rules of the specification); the cache bank's
       proofs of ``make formal`` (bounded at 12 and 11 cycles)
   * - DR-5
     - A write burst answered SLVERR arrives after later bursts of the job
       were issued, and the failing burst covers several nodes, so the
       in-order read-error rule cannot apply.
     - medium
     - Burst boundaries depend only on addresses and job boundaries. After
       an error response no new burst of the job starts. The record names
       the first node in CSR order in a failing burst.
     - top_errors ``test_write_error`` (record and later bursts);
       top_unaligned_write_error ``test_unaligned_write_error`` (also the
       landed rows); unit_writeback ``write_error`` and
       ``write_error_short_bursts``
   * - DR-6
     - Each miss held an MSHR for the round trip, so a cold cache job
       reached 0.41 lines per cycle against the 1.8 target.
     - high
     - A miss without a free MSHR, or a ninth merge, becomes a
       non-allocating read into its own reorder entry. Use case 1 runs with
       bypass set and is also measured with the cache on.
     - top_usecase_1_cached ``test_use_case_1_bf16_cached`` (1.998 beats
       per cycle with the cache on, cold) and top_usecase_1_bypass; top_review_rmat_cold
       ``test_rmat_cold_cache`` (R-MAT through a cold cache, 2.02 line
       requests and 0.66 beats per cycle, reported without a target, and
       fails if no miss reads around the cache)
   * - DR-7
     - Slots were freed only at writeback, which a non-last segment never
       reaches, so 16 segments of one hub held all 16 slots.
     - high
     - A slot is freed when its last entry retires, and the partials belong
       to the node.
     - top_control_slots16 ``test_hub_100k_split_same_bits`` (8-element
       rows, 16 slots, threshold 64); top_review_long_row_hub_slots16
       ``test_long_row_hub_more_segments_than_slots`` (a 1,100-edge hub on
       1,024-element rows in 18 segments at 16 slots, against the model,
       which does not split); top_ops ``test_split_hub_same_bits``;
       unit_csr_walker ``split_hubs``. A 100,000-edge hub on 1,024-element
       rows is not run, because its 1.6 million chunks take as many cycles
       in the tree.
   * - DR-8
     - Only the first use of a prefetched line prefetched further, so lines
       1 to D-1 of every stream were demand misses in turn (about 600 stall
       cycles per job at use case 1 rates, 4,900 at use case 2 rates).
     - high
     - A demand miss, a stream start or a rise of the distance prefetches
       every line up to the distance. The rate is measured over non-stall
       cycles. The next job's streams open early.
     - unit_index_streamer ``sequential_stall`` (0.75% of cycles over 24
       back-to-back jobs) and its counter identities; top_ops
       ``test_counters``; top_usecase_6 (0.78% stall cycles over
       back-to-back 200-node jobs, with the walker sending each job's edge
       range ahead). N is compared with the model. P, A, alpha, B, beta, D
       and delta are timing counts in the specification (Counters), so they
       are checked only through its identities and not against the model.
   * - DR-9
     - A degree-1 node holding BF16 0xFFC0 passed every stage and was
       written as is, and FP32 0x7F800001 rounded to BF16 +Inf.
     - medium
     - Unpack canonicalizes NaN lanes, and output conversion maps any NaN to
       the canonical NaN.
     - top_ops ``test_nan_and_signed_zero_short_nodes``; arith_fp32_add,
       arith_fp32_maxmin, arith_bf16_to_fp32, arith_fp32_to_bf16
   * - DR-10
     - Groups of one node wasted positions (3.66 edges per cycle at Poisson
       degree 16), and in-order issue to banks without queues accepted
       2.94 lookups per cycle, below the 3.5 of use case 2.
     - high
     - Five-entry queues per bank with out-of-order bank completion. For max
       and min, rows fill lane groups across nodes, and a segmented comparator
       scan combines only rows of one node, leaving every node's bits
       unchanged. For sums, weighted sums and means on 8 and 16-lane rows,
       small nodes share a group after a node's last partial group in
       aligned blocks, each node taking the tree level that closes its block,
       so their bits are unchanged too.
     - top_main ``test_mixed_short_rows`` (bit-exact, degrees 1 to 9);
       unit_unpack ``max_min_fill_groups`` and ``max_fill_full_rate``
       (3.89 rows per cycle), ``packed_sum_groups`` and
       ``packed_sum_full_rate``; unit_reduce_norm ``max_min_filled_groups``,
       ``max_filled_groups_at_full_rate``, ``packed_sums_low_degrees`` and
       ``packed_sums_at_full_rate``; top_usecase_2 (bit-exact against NumPy
       reduceat, 3.91 edges per cycle on Poisson degree 16)
   * - DR-11
     - With hits queued behind misses, 512 reorder entries held
       3.2 lookups per cycle, and 64 slots held until writeback passed
       0.34 nodes per cycle on runs of degree-0 and degree-1 nodes.
     - high
     - 1,024 reorder entries by default, slots freed at retire, and a run of
       degree-0 nodes shares one slot and one marker.
     - top_main ``test_long_degree_zero_run`` (10,000 degree-0
       nodes, rows checked, no rate measured); top_usecase_3 (tree busy 94.8%)
   * - DR-12
     - A descriptor fetch answered SLVERR has no job ID to report.
     - low
     - The completion record names the ring and the ring index, with job ID
       0 and ERR_DESC_FETCH.
     - top_errors ``test_descriptor_fetch_error``; unit_cmd
       ``fetch_error_and_error_record``
   * - DR-13
     - A feature table whose end is not on a 64-byte boundary lets a line
       read inside the table pass its end.
     - low
     - The table is given in whole lines from a 64-byte aligned base, and the
       descriptor check rejects any other.
     - top_errors ``test_invalid_descriptors``; unit_cmd
       ``descriptor_check_faults``
   * - DR-14
     - A cache invalidate with cache jobs still being dispatched never finds
       the cache idle.
     - low
     - An invalidate holds dispatch until it completes.
     - top_review_invalidate_queued
       ``test_invalidate_with_cache_jobs_queued`` (CTRL.invalidate written
       with cache jobs in flight and 12 queued on three rings, no dispatch
       while it reads 1, later jobs read every line again); top_control
       ``test_invalidate_sees_bypass_writes``; unit_feature_cache
       ``test_c8_invalidate``
   * - R2-1
     - FP32 sum with 1,024-element rows, the output row starting 2 KB into a
       4 KB page. The last line of the node's last edge is delayed, then
       returns SLVERR. Chunks 0 to 7 were already complete, normalized and
       written up to the page boundary, so half the row of a failing node is
       in memory.
     - high
     - Normalization starts a node only after its last reorder entry has
       retired without error. The pool holds the node's words until then.
     - top_review_partial_row ``test_failing_node_writes_no_partial_row`` (the delayed, failing last line of a 1,024-element row across a 4 KB page); unit_reduce_norm ``failed_node_and_abort``; top_errors ``test_feature_slverr``
   * - R2-2
     - Job A ends with a 100,000-edge hub. Job B's index streams open at
       once and, with the distance clamped to the whole buffer, take every
       line that A frees. A's next demand line finds no space and the engine
       hangs.
     - high
     - The next job's index and weight prefetches allocate buffer lines only
       after the current job's last line of that stream has been requested.
     - top_review_next_stream ``test_next_job_waits_for_hub_index_stream`` (a 30,000-edge hub at a 300-cycle index latency, then a second job); unit_index_streamer ``abort_full_window``
   * - R2-3
     - Job A (bypass) writes table H, then job B of the same ring (cached,
       invalidate set) gathers from H. The invalidate waited only for cache
       jobs, so B read old rows of H, cached them and completed OK.
     - high
     - The invalidate flag also waits for every earlier job of the ring to
       complete. A fence flag gives the same wait without an invalidate.
       Unfenced jobs are unordered.
     - top_control ``test_fence_orders_behind_ring_writes`` and ``test_invalidate_sees_bypass_writes``; unit_cmd ``fence_waits_for_ring``
   * - R2-4
     - The producer index and interrupt were set when the record's write was
       issued. With the write held 200 cycles, the host read the previous
       record. With SLVERR on it, the index passed a record that never
       existed.
     - medium
     - The producer index and completion status advance only after the
       record's OKAY response. An error response sets the sticky CPL_ERR
       with the ring and job ID.
     - top_control ``test_completion_write_error`` and ``test_completion_write_error_twice``; unit_cmd ``completion_record_error``
   * - R2-5
     - Row pointers 0, 40, 24, 48 give node 1 a degree of 2^32 - 16. The
       walker splits it into about two million segments and either waits
       for ever at the stream end or reads far past the index array, and
       every ring stops behind it.
     - high
     - The walker checks that each row pointer is not below its predecessor
       and not above the job's final pointer, and fails the job at that node
       with ERR_ROWPTR_BAD.
     - unit_csr_walker ``bad_pointer``; top_errors ``test_rowptr_checks``
   * - R2-6
     - Max pooling on 16-element rows at degree 5: a one-row tail group per
       node gives 2.5 edges per cycle, and random degrees averaging 8 give
       3.37, below the 3.5 of use case 2.
     - medium
     - For max and min, whose order is free, the next node's first edges
       fill free row positions of a group, and each node keeps one
       accumulator instead of eight partials.
     - unit_reduce_norm ``max_min_filled_groups`` (groups of up to eight
       nodes, nodes across groups, markers between them); top_usecase_2
       (bit-exact against NumPy reduceat)
   * - R3-1
     - Job B's row-pointer lines (or the index lines that its early-opened
       stream prefetched) are delayed 400 cycles and its ring is aborted
       before they return. B's completion record was written 119 to 236
       cycles before those reads returned.
     - medium
     - The walker holds a failed or aborted job's end until every pointer
       line it requested has returned, and the index streamer holds a job
       end until no line of the job's streams is in flight. A window slot is
       freed only once its line has arrived, so a later job cannot take
       B's late line.
     - top_abort_reads ``test_abort_with_pointer_lines_held`` and
       ``test_abort_with_prefetched_index_lines_held``
   * - R3-2
     - An abort meets a job whose index stream was opened early. The
       specification gave no outcome for that job's index and weight reads.
     - medium
     - Specified: after the abort takes effect the job's streams take no new
       lines, at most 6 reads per stream and 10 per job are still issued for
       lines taken before it, and every line returns before the record.
     - top_abort_reads (all abort cases check the bound)
   * - R3-3
     - node_first mod 16 = 15 with the next pointer, on the next line, below
       it. The range opener sees only the first and final lines and opens a
       non-empty range for a job that then fails at node_first.
     - low
     - The architecture now says that the opener checks only the first
       pointer against the final one, so index and weight reads of such a
       job can be issued.
     - top_abort_reads ``test_first_pointer_at_line_end``
   * - R3-4
     - The job-boundary budget counted 96 nodes left when the next job's
       first line is requested. The count is 80 to 95, so the degrees below
       which a boundary still stalls are 7.5 and 13.1, not 6.25 and 11.
     - low
     - The walker's window was deepened to 16 lines, so the next job's
       first line goes out when 208 to 223 nodes are left (architecture,
       budgets).
     - unit_csr_walker ``window_depth``; top_max_pooling_low_degrees
       reports the stall share
   * - R3-5
     - The bound of 14 port-1 transfers after a disabling write assumes that
       the hold reaches gather issue and stage 3 of the cache within one
       cycle of the write, which no document states. Each cycle of delay can
       add one transfer.
     - low
     - The architecture (Port-1 change) requires the hold at gather issue
       and the cache's read slots by the write's first BVALID cycle and
       counts 4 + 2 + 8 = 14 committed reads (6 without a cache). In the RTL
       both holds start in that cycle, gather's from its registered copy of
       the CTRL bit and the cache core's from its own comparison of the CTRL
       bit with the active port, so the bound holds with no cycle to spare.
     - top_review_port1_bound ``test_port1_disable_bound_sweep`` (the write
       at 14 phases of a port-1 ARREADY release and in 6 free-running
       rounds, at most 10 seen) and top_review_port1_bound_nocache (bound 6,
       at most 6 seen); top_port1_held
       ``test_port1_change_with_reads_held`` (at most 12 seen)
   * - R3-6
     - During a pending port-1 change, a bank whose stage 3 holds a read
       stops, and its fill write can wait a full round trip for the switch,
       not the two cycles that the cache section states. Where further
       returned fills of the bank wait is not documented.
     - low
     - Specified in the architecture (Feature cache, Port-1 change). Returned
       fills wait in their MSHRs' line data, at most 8 per bank, with no
       return stalled, until the switch. The wait is bounded by the giving
       port's drain, and when port 1 is enabled, by issue stopping behind
       the held read.
     - top_review_port1_fills ``test_port1_change_with_fills_waiting``
       (four disables and four enables under random latency and
       backpressure, with reads returning and lookups hitting while each
       change waits; which bank stops is not visible at the ports)
   * - R3-7
     - The reduction's node-result queue of 32 takes up to 9 results a
       cycle. The documents give no rule that keeps a burst of degree-1
       short-row max nodes from filling it while groups are in the scan.
     - low
     - A group is accepted only when all its results fit in the queue's
       free entries, counted from issue (architecture, Reduction tree).
     - unit_reduce_norm ``node_queue_burst_output_held`` (the queue reaches
       0 free entries with the output held); top_node_result_burst
       ``test_node_result_burst`` (degree-1 max and min nodes on 8- and
       16-element rows, write port held for 800 to 1,200 cycles at a time)
   * - R3-8
     - The segmented scan must take row r - 2^l only when no node starts in
       (r - 2^l, r], r included, and a row split across retire beats must
       keep its row. The documents were loose on both.
     - low
     - Specified in the architecture (Reduction): a row takes row
       r - 2^l only when no node starts between them.
     - unit_reduce_norm ``max_min_filled_groups``; top_short_rows
   * - R3-9
     - BF16 output rows that are not line-aligned (out_stride 130) make a
       64-byte entry span two lines, which the normalization's one piece
       per entry does not describe.
     - low
     - Specified in the architecture (Normalization and pack): an entry is cut at
       line ends, so each piece holds whole rows of one line, and an entry
       whose first row starts mid-line leaves one piece more.
     - top_unaligned_rows ``test_unaligned_rows``, top_unaligned_write_error
       ``test_unaligned_write_error`` and top_unaligned_abort
       ``test_unaligned_abort``
   * - R3-10
     - The normalization relied on node-result fields that only the
       reduction change defined, and the two queues in series (32 and 8)
       were sized apart.
     - low
     - Both changes were merged together.
     - unit_norm; unit_reduce_norm
   * - R3-11
     - A weighted sum whose index and weight arrays sit at different offsets
       within a line gives beats whose weights come from two lines, and the
       4.0 edges per beat figure does not hold.
     - low
     - Specified in the architecture (Index streamer). Each edge takes its
       index and weight from its own stream's line, and line ends of either
       stream end no beat except a job's first, so long nodes keep four
       edges per beat whatever the phases.
     - top_review_line_phases ``test_weighted_sum_line_phases`` (12 offset
       pairs, FP32 and INT8 features, rows of 8 to 200 elements, against
       the model); top_review_line_phase_rate
       ``test_weighted_sum_line_phase_rate`` (edges per cycle at six phase
       pairs, as no port shows beats)

Neighbor sampling
=================

The plan for neighbor sampling was reviewed in the same way before its RTL,
against the released design, and every case below was fixed in the plan.
The top-level sampling tests are in ``dv/tests/test_abx_sampling.py`` and
run under top_sampling (``dv/tests_sampling.mk``), split into
top_sampling_part1 to top_sampling_part5. top_sampling_s6_slots16,
_slots128, _nocache, _cache32, _out32, _out256 and _one_port run
``test_s6_determinism`` at the build parameter ends, and
top_sampling_weighted_nocache runs ``test_weighted_sampled`` on the
cache-less build. The sampler's own tests run under unit_sampler
(``dv/tests_sampler.mk``).

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 35 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DS-1
     - The index streamer finds a job's record by counting job ends and
       closes it with that job's end. With the end of a sampled job going
       only to the sampler, the next unsampled job's nodes matched the
       sampled job's empty record, and four sampled jobs in a row left four
       records open, so the walk waited for a fifth range forever.
     - high
     - Every job end goes to both the streamer and the sampler. A sampled
       job opens an empty range, whose record its job end closes, and gather
       issue consumes the job end of both sources and passes one on.
     - top_sampling_part4 ``test_ds1_back_to_back`` (18 jobs on one ring:
       10 sampled, 7 of them in a row, 7 unsampled and one op 5 job, with
       records, rows against the model and SciPy, descriptor-port and
       feature reads and bursts checked); unit_index_streamer
       ``sampled_job_ends`` and ``sampled_job_ends_early``; unit_csr_walker
       ``sampled_run_then_unsampled``; unit_gather_issue
       ``sampled_jobs_in_a_row``
   * - DS-2
     - A SAMPLE job's list queue carried only picks, so a node of degree 0
       wrote no row and rows_written fell short.
     - medium
     - The list queue carries one record per node (node, d', last) and one
       per degree-0 run, and writeback pads words d' to K - 1.
     - top_sample_jobs ``test_sample_rows`` (degree-0 runs at the start,
       middle and end of SAMPLE jobs of fanouts 1, 10 and 64, every row and
       rows_written checked); top_sample_jobs_empty; unit_gather_issue
       ``sample_job_nodes_and_runs``; unit_writeback ``sample_rows``
   * - DS-3
     - A partly posted pair at the head of the highest-priority ring blocked
       every lower ring. SLVERR on the first line of a pair left the
       extension to be read as a descriptor, giving a second record or a
       false job. The completion mask had no room for new check bits, and
       op 5 with its INT32 output failed BAD_OP and BAD_OUT_FMT.
     - medium
     - A ring is eligible only when the whole pair is posted, and a pair in
       a ring of two entries fails BAD_EXT_RING. The extension carries a
       mark that no version 1.0 descriptor has, and a marked slot at
       RING_HEAD is consumed without a record. The mask widens to 16 bits.
       Op 5 with sampling enabled is exempt from BAD_OP and from the INT32
       rule of BAD_OUT_FMT, and BAD_SAMPLE_OP checks its row length and
       output format.
     - top_sampling_part2 ``test_ds3_ring_pairs`` (a half-posted pair on
       ring 0 beside traffic on rings 1 to 3, a pair across the wrap of an
       eight-entry ring, SLVERR on the first, the second and both lines of a
       pair with the records and RING_HEAD checked, and a pair in a ring of
       two entries, whose extension posted later is consumed without a
       record); unit_cmd ``half_posted_pair_beside_lower_rings``,
       ``pair_across_wrap``, ``pair_fetch_errors``,
       ``extension_check_bits`` and ``marked_slot_consumed_silently``
   * - DS-4
     - With picks 57 and then 12 both out of range, the released rule named
       the lowest edge (b + 12), gather issue's in-order lanes found b + 57
       first, and the plan named a third order.
     - medium
     - The error of a sampled job names b + p_i of the first failing pick in
       pick order, for range and read errors alike.
     - top_sampling_part2 ``test_ds4_failing_picks_out_of_order`` (two
       out-of-range picks out of position order, and SLVERR on the index
       lines and on the weight lines of two picks out of position order,
       each record checked against the first failing pick in pick order);
       top_sampling_part1 ``test_s5_sampled_errors``; unit_sampler
       ``test_pick_line_errors``; unit_gather_issue
       ``sampled_range_error_names_lane_edge``
   * - DS-5
     - Whether a node's lookup hits, merges or misses on a line that another
       node read depends on latency and backpressure, and a released line is
       read again, so the pick-line counters could not equal the model's.
     - medium
     - PICKS, PICK_REPLACE and PICK_LOOKUP are exact. PICK_HIT, PICK_MISS
       and PICK_MERGE are timing counts, checked through hits + misses +
       merges = lookups and misses = pick-line reads. A lookup matches only
       lines of its own job.
     - top_sampling_part3 ``test_ds5_counters`` (bypassed, weighted and
       cached batches with Floyd replacements, PICKS, PICK_REPLACE and
       PICK_LOOKUP against the model and the independent sampler, the two
       identities against the pick-line reads seen, EDGES equal to PICKS
       and the index stream counters at 0); unit_sampler, whose tests
       check the identities and, on jobs not aborted, the exact counts

Two smaller points were fixed in the plan. Threefry-2x32-20 has six key
injections, and two rounds per stage leave no timing margin, so the
generator takes one round per stage. The uniformity test runs on the
sampler's own testbench over many nodes of one degree (unit_sampler
``test_chi_square_uniform``), because a sample depends only on the seed, the
node and its degree. The budgets of the plan were recomputed and hold, and
they are given in the architecture under Budgets.
