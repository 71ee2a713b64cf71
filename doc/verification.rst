==========================
Abbeyleix-GNN Verification
==========================

The block is verified at the top level by a cocotb 2.1 testbench that runs on
the simulator and on Verilator, against one Python transaction model written
from the Abbeyleix-GNN Interface Specification. The model predicts every
output row bit for bit, every completion record, the error record and every
counter that the specification marks exact. NumPy, SciPy and ml-dtypes check
the model independently.

Expected values
===============

Transaction model
-----------------

The model (package ``abx_model`` in ``dv/model``) takes the memory image,
the descriptors and the register writes. For each job it checks the
descriptor, reads the row pointers, indices, weights and feature rows from
the image and reduces each node in the summation order of the specification
(section Aggregation, Summation order): short rows in groups of k rows with
the pairing tree, long rows one edge per group, P partial accumulators folded
from their first group and the fixed combine tree over the partials. The
FP32 adds and multiplies are NumPy binary32 operations with every NaN
replaced by 0x7FC00000. Max and min use an integer ordering key in which -0
lies below +0 and return the canonical NaN for any NaN operand. INT8 jobs
accumulate in integers and wrap to INT32.

Mean and the INT8 scale are computed exactly on integers (the FP32 value as
a significand and exponent, M and the scale likewise) and rounded once to
FP32 or BF16 with round to nearest even, subnormals kept and overflow to
infinity. ReLU is applied to the exact value before that rounding. The
degree reciprocal is ``M = floor(2^(31+L) / d)`` with ``L = floor(log2 d)``.
The split threshold does not enter the model, since edges are numbered
across segments and a split node has the same bits as an unsplit one.

For short rows the model can form its lane groups three ways: one node per
group, shared groups in which a node's last partial group sits in an aligned
block of 2^ceil(log2 r) positions followed by later nodes, and packed groups
in which every row takes the next position (max and min only). A segmented
pairing tree, which adds only rows of one node, reduces each group. The
model's tests show that the shared groups give the bits of one node per group
for every short row length, op and format, that packed groups do so for max
and min, and that packed groups change the bits of sums, so the comparison
can fail.

Errors follow the specification's in-order rule (section Errors and abort):
the first failing node in node order, the lowest failing edge within it,
rows of earlier nodes written and nothing of that node or later ones. The
writeback model cuts a job's rows into lines with byte strobes and the lines
into bursts of at most 16 beats that stop at 4 KB pages, gaps and job ends.
For a write error it names the first node with a byte in a failing burst,
and rows_written is counted from the bursts that the testbench saw answered
OKAY, because which bursts are issued before the error response depends on
timing.

The command side of the model arbitrates the rings (priority, then rotation
after the ring last selected at that priority), reserves completion slots
with the specification's full rule, and keeps IRQ_STATUS and ERR_INFO.

For a sampled job the model reads descriptor pairs from two ring slots,
applies the extension's check bits, consumes a marked slot at the ring head
without a record and gives the fetch-error records of a failing pair. It
forms each node's picks with its own Threefry-2x32-20 and the sampling rule
of the specification, reduces the picked rows in pick order with d' in
place of d, names the first failing pick in pick order in an error record,
and counts picks, Floyd replacements and pick-line lookups. A SAMPLE job
(op 5) takes the same picks and writes each node's row of K column indices
in pick order, padded with 0xFFFFFFFF, as an ordinary INT32 row of the
writeback model. It reads no weight or feature line and adds nothing to the
feature and cache counts.

The model checks at import that NumPy float32 addition rounds to nearest
even and keeps subnormals on the machine, and refuses to run otherwise.

Independent checks
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Independent check
   * - sum, weighted sum, mean (FP32, BF16 features)
     - ``scipy.sparse.csr_matrix @ features`` in float64, with the error
       bound ``n u (1 + u)^(d+1) sum|w x|`` (n = d - 1 for sums, d for
       weighted sums, u = 2^-24) plus the output rounding
   * - max, min
     - ``numpy.maximum.reduceat`` and ``minimum.reduceat`` with the
       specification's NaN and signed-zero rules applied on top, degree-0
       nodes as +0
   * - BF16 conversions
     - ml-dtypes ``bfloat16`` casts, every NaN mapped to 0x7FC0
   * - INT8 sums and weighted sums
     - NumPy int32 sums (wrap-around), weights by ``numpy.round`` and clip
   * - exact rounding
     - float64 to float32 casts for FP32, ml-dtypes for BF16
   * - mean and INT8 scale
     - within 1 ulp of the float64 quotient
   * - picks of sampled jobs
     - a sampler written in the tests on randomgen's ThreeFry (the
       generator's counter set one below the block, since randomgen steps
       it before each block), whose sampled adjacency in pick order then
       takes the checks above

NumPy maximum behaviour
-----------------------

The following was seen with NumPy 2.4.6 on the project's machines and is
asserted by the model's unit tests, so a change shows up there:

- ``maximum(+0, -0)`` returns -0 and ``maximum(-0, +0)`` returns +0, so the
  second operand wins on equal values and ``maximum.reduce`` of a signed-zero
  pair depends on the order;
- ``maximum`` of two NaN scalars returns the first (0x7FC00001 over
  0x7FC00002), and ``maximum(1.0, NaN 0xFFC00005)`` returns 0xFFC00005
  unchanged;
- ``maximum.reduce`` over three elements keeps the payload and sign of the
  NaN (0xFFC00005), while over 100 elements, where the vector path runs, it
  returns the canonical NaN 0x7FC00000.

NumPy's results therefore depend on order and length, and the independent
check replaces any result of a segment holding a NaN by 0x7FC00000 and
resolves zero results by the presence of +0 (max) or -0 (min).

Testbench
=========

``dv/tb/abx_tb_top.sv`` instantiates ``abx_top`` with its parameters passed
through and renames the ports to the names that cocotbext-axi attaches to by
prefix (``s_axil_*``, ``m_axi_desc_*``, ``m_axi_feat0_*``, ``m_axi_feat1_*``,
``m_axi_out_*``, ``clk``, ``rst_n``, ``irq``).

The register port is driven by cocotbext-axi's ``AxiLiteMaster`` with random
pauses on all five channels. The RAM models of cocotbext-axi answer one
burst at a time and in order, so the memories are built on its lower-level
channel interfaces instead. The read memory takes AR through an
``AxiARSink`` and drives R through an ``AxiRSource``. It holds each request
for a random latency (or a fixed one for throughput runs) and then returns
any ready request whose ID has no older request pending, so bursts of
different IDs come back out of order. The write memory takes AW and W, writes
the strobed bytes, answers SLVERR for bursts that touch a fault line (and
then writes nothing) and returns B after a random latency. Every channel of
every port has random pauses. All memories share one image with the model.

Monitors
--------

Every test runs these checks:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Invariant
     - Check
   * - every edge contributes exactly once
     - every output row equals the model's bit for bit, and the output
       region holds a fill pattern wherever no row is due
   * - every read returns once and is consumed once
     - AR count equals RLAST count per port, nothing is pending in any
       memory once STATUS.idle is set, and for bypassed jobs the multiset of
       feature lines read equals the model's
   * - descriptor-port reads
     - for jobs that complete OK without fence, one read of the descriptor
       and of each line of their row-pointer, index and weight arrays
   * - no row is written twice
     - no output byte is written by two bursts
   * - no read leaves the feature table
     - every feature read is one aligned 64-byte beat inside a submitted
       job's table, and every descriptor-port read lies in a ring or an
       array line
   * - write bursts
     - at most 16 beats, AWID 0, full-width, no 4 KB crossing, WLAST right;
       for clean jobs the bursts equal the model's, and records are one full
       beat
   * - stalled transfers
     - on every channel of the register port and the four managers, a
       transfer whose ready is low stays presented with its payload unchanged
       until it is accepted (a check in the testbench top, which fails the run
       and the test that reads its flags)
   * - RREADY and BREADY
     - never fall while rst_n is high
   * - reset
     - no ready or valid output is high while rst_n is low
   * - hangs
     - a cycle watchdog fails the test once its cycle budget is spent, and
       every wait polls against it

Stimulus
--------

Graphs come from ``dv/tb/abx_tb/graphs.py``: uniform random graphs with
Poisson degrees, R-MAT power-law graphs from NumPy, graphs with hubs, and
directed degree lists. Feature tables are random FP32 values over a wide
exponent range, BF16 codes or INT8 values, optionally salted with NaNs of
both signs and payloads, infinities, signed zeros and subnormals. Seeds are
fixed per test and can be changed with ``ABX_SEED``.

Random job mixes
----------------

``dv/tb/abx_tb/random_job.py`` draws legal descriptors field by field and
places each job's arrays itself, so that a run reaches field values that the
directed tests fix. A drawn descriptor is put through the model's descriptor
check, and the test fails if any bit of the mask is set.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Drawn values
   * - in_fmt, op, out_fmt
     - every format and op, and every output format allowed for the pair.
       A batch of 5 or more jobs holds every format and every op
   * - row_len
     - 1 to 32, 33 to 256 and 257 to 1,024, and the chunk and slot edges
       (1, 8, 9, 16, 17, 32, 33, 64, 65, 128, 1,023, 1,024)
   * - feat_stride
     - row_bytes, row_bytes plus a few elements, a multiple of 64, or any
       multiple of elem up to the 16-bit limit
   * - feat_base, feat_rows, feat_lines
     - a new line-aligned table, or a table of an earlier job of the same
       format read with another row length and stride. Tables sometimes
       end in spare lines, and some edges name the last row
   * - rowptr_base, col_base, weight_base
     - each array at its own 4-byte offset within a line. The first node
       and the first edge number are 0, small or large, so the bases lie
       below the arrays by 4 bytes per node or edge. weight_base of other
       ops is any 48-bit value
   * - node_first, node_count
     - node_first 0, small or large (up to 2^32 - 1 minus node_count, with
       the output rows inside memory), and node_count 0 to 160
   * - out_base, out_stride
     - out_stride as feat_stride, also a multiple of 64 plus a few
       elements, and out_base at any element offset in a line. Rows of
       consecutive jobs sometimes share a line
   * - degrees
     - Poisson degrees of mean 0.5 to 24, runs of degree-0 nodes, nodes
       whose edges name one or two rows only, and, where the job's budget of
       about 1,500 feature line requests allows, a hub of T + 1 to 3T + 7
       edges for the split threshold T
   * - relu, bypass, irq_en, fence, invalidate
     - 30%, 50%, 30%, 10% and 5% of jobs
   * - int8_scale, wfrac
     - scales of both signs over several decades and the special values 0,
       -0, infinity, NaN, the smallest subnormal and the largest normal,
       and wfrac 0 to 15. Where the descriptor ignores them, both are any
       value
   * - edge weights
     - normal values at three spreads, with NaN, infinities, signed zeros
       and 100,000 in some jobs
   * - SPLIT
     - per batch 0 (acting as 64), 64, 128, 192, 320 or 2,048, with random
       bits 5:0, which must read back as 0
   * - ext, sample, replace, fanout, seed
     - 45% of jobs extended (``ABX_RANDOM_EXT``), a fifth of those with
       sampling off and the other fields at any value. Fanout 1, 64 or any
       value between, with or without replacement (capped by the job's
       edge budget), and random seeds with the ends 0 and all ones
   * - SAMPLE jobs
     - after each job, with odds ``ABX_RANDOM_SAMPLE`` (one seventh of the
       extended share unless given), an extra SAMPLE job with R = K (1, 64
       or any value between), INT32 output, either mode, any feature format and about 2,048 picks at
       most. In 15% of them one field is changed so that the check fails
       (FP32 or BF16 output, sample 0, op 6, ext 0 or R = K - 1). They come
       from a generator of their own, so the other jobs of a seed are drawn
       as before

A run draws its read latency range, write latency, pause odds (the same on
every channel) and ring priorities from the seed, posts each job on a random
ring of four and rings the doorbells in random order. Each batch is checked
against the model and independently. The checks are:

- every record and every output row bit for bit, and the fill pattern in
  every gap;
- each job's rows against NumPy and SciPy: ``maximum.reduceat`` bit for bit
  for max and min, the float64 summation bound of the Independent checks for
  FP sums (lanes with a NaN or an infinity input checked only for the
  canonical NaN where a NaN is present), NumPy int32 for INT32 output, one
  rounding of the exact value for scaled INT8 output (an infinite or NaN
  scale against the model only), and zero rows for degree 0;
- the batch's write bursts, descriptor-port reads and feature reads (each
  bypassed line request read once, further reads only of lines requested by
  cached jobs);
- EDGES, ROWS and PF_N against the model, the cache counts against the line
  requests and the identities of the specification, FEAT_BEATS1 zero with one
  port, and IRQ_STATUS.done set exactly when a job had irq_en;
- PICKS, PICK_REPLACE and PICK_LOOKUP against the model, unless a job was
  aborted, and the rows of sampled jobs on the adjacency that the
  independent sampler draws;
- the rows of SAMPLE jobs bit for bit against the independent sampler's
  lists, and for a SAMPLE job that fails its check an untouched output
  region, IRQ_STATUS.error and the error registers.

Each batch has its own cycle budget for the watchdog, set from its line
requests, nodes and edges. Every job of a run is printed on a line starting
with ``batch``, with its drawn fields, and the run ends with the seed, the
totals and a tally of the drawn values on lines starting with ``drawn``.
``ABX_RANDOM_JOBS`` and ``ABX_RANDOM_BATCHES`` size a run (6 and 2 unless
given) and ``ABX_RANDOM_ONLY`` (for example ``0.2,1.5``, batch and position)
posts only the named jobs while the draws stay those of the full run, so a
failing job can be replayed alone.

``ABX_RANDOM_FAULTS`` (0 unless given) is the share of batches that are
fault batches, chosen by a generator of their own. In a fault batch each job
fails, with odds 0.35, in one of eight ways: an index not below feat_rows, a
row pointer below its predecessor or above the final pointer, an SLVERR on a
row-pointer, index, weight or feature line, an SLVERR on the descriptor
fetch, or a descriptor field that the check rejects. A feature line fails
only in a table that no other job reads, because a failed fill reaches every
request that joined it. With odds 0.6 the batch also aborts one of its rings
at a random time after the doorbells, waits for ABORT to clear and enables
the ring again, so the descriptors left in it run. The model predicts the
record and rows of every failing job, and the independent check covers the
nodes before the failing one. An aborted job must report ERR_ABORT with node
and edge 0 and rows_written equal to its rows written in full, its rows must
be a prefix of the model's with at most one row partly written, and no burst
holding its rows may start more than 64 cycles after the abort. A fault
batch also checks ERR_INFO and the registers beside it against the first
failing record and the error and fetch_err bits of IRQ_STATUS. It requires
only the reads of the jobs that completed OK, and it checks PF_A + PF_B
against the index and weight line reads seen, each line read at most once,
in place of PF_N and PF_DELTA.

``ABX_RANDOM_SAMPLE_MIN`` (0 unless given) is the number of valid SAMPLE
jobs that a run must post. A SAMPLE job counts when its descriptor passes
the check, it forms at least one pick, no fault was drawn for it, the
model's record has status OK and no abort cut it. From 2 on, the counted
jobs must also hold both modes and at least two fanouts. A run that falls
short fails with a problem starting with ``stimulus:``, and every run logs
its counted jobs by mode and fanout on the line starting with ``drawn valid
SAMPLE jobs``.

Each entry of ``dv/tests_random.mk`` gives this number, and make stops at an
entry that gives none. An entry above 0 also sets ``ABX_RANDOM_SAMPLE`` to
``RANDOM_SAMPLE_ODDS`` (0.5). Its other jobs keep their draws, because SAMPLE
jobs come from a generator of their own. The soak cases
(``top_random_mix_start1006``, ``_start1007`` and ``_abort_mean``) give 0 and
keep the generator's own odds, so that they post the jobs they were
registered with. The soak keeps these odds too and requires no SAMPLE job.

The table gives the counted SAMPLE jobs of each CI run with the generator's
own odds and with odds 0.5, as fanouts without replacement and then with
replacement, and the cycles that the run simulated, which are the same on
both simulators.
Every run passed with the odds of 0.5 on the simulator (``make
test-NAME SIM=$(SIM_MAIN)``) and on Verilator, the runs of the default build
with ``make test-NAME SIM=verilator`` and the others, whose entries name the
simulator alone, with the same cycles through ``make soak`` (``SOAK_BUILDS``
set to the build, ``SOAK_SEEDS`` to the run's seed, ``SOAK_BATCHES=2
SOAK_BATCH_JOBS=6 SOAK_FAULTS=0 SOAK_START_SEED=1``, and
``ABX_RANDOM_SAMPLE=0.5 ABX_RANDOM_SAMPLE_MIN=3`` in the environment).

.. list-table::
   :header-rows: 1
   :widths: 20 9 17 28 13 13

   * - Run
     - Required
     - Own odds
     - Odds 0.5
     - Cycles, own odds
     - Cycles, odds 0.5
   * - ``top_random_mix``
     - 3
     - 2 (6, 34; none)
     - 3 (1, 64; 41)
     - 12,983
     - 14,916
   * - ``_seed2``
     - 3
     - 0
     - 7 (47, 50; 32, 36, 41, 50, 64)
     - 18,168
     - 21,946
   * - ``_slots16``
     - 3
     - 0
     - 5 (25; 1, 38, 49, 63)
     - 16,978
     - 17,814
   * - ``_slots128``
     - 3
     - 2 (38, 64; none)
     - 6 (38, 47, 62, 64; 3, 32)
     - 9,450
     - 11,349
   * - ``_out32``
     - 3
     - 0
     - 5 (64; 6, 25, 56, 63)
     - 11,835
     - 14,191
   * - ``_out256``
     - 3
     - 0
     - 3 (34; 18, 19)
     - 10,659
     - 12,850
   * - ``_one_port``
     - 3
     - 0
     - 6 (6, 21, 64; 1, 8, 64)
     - 14,842
     - 17,569
   * - ``_nocache``
     - 3
     - 1 (64; none)
     - 5 (1, 1, 10, 43; 47)
     - 11,678
     - 13,313
   * - ``_cache32``
     - 3
     - 3 (8, 33; 1)
     - 6 (1, 3, 24, 42, 46; 1)
     - 17,584
     - 17,852
   * - ``_four``
     - 2
     - 0
     - 2 (1; 41)
     - 5,963
     - 6,915
   * - ``_start1006``
     - 0
     - 0
     - 0 (odds unchanged)
     - 2,651
     - 2,651
   * - ``_start1007``
     - 0
     - 0
     - 0 (odds unchanged)
     - 1,702
     - 1,702
   * - ``_abort_mean``
     - 0
     - 1 (64; none)
     - 1 (odds unchanged)
     - 14,975
     - 14,975

SAMPLE jobs that fail their check are also drawn and not counted: one in
``top_random_mix`` with either odds, and with odds 0.5 one in ``_out256`` and
``_nocache`` and two in ``_one_port``. So are valid SAMPLE jobs without a
pick, with odds 0.5 two in ``_seed2`` and ``_cache32`` and one in
``_slots128``, ``_out32`` and ``_one_port``, and with its own odds one in
``_abort_mean``. With odds 0.5 a run simulates 2 to 21%
more cycles. Measured side by side on the simulator, two runs at a time at
load averages of 7 to 10, the runs took 19 to 49 s of processor time with
the generator's own odds and 22 to 56 s with odds 0.5. Most took 0 to 9 s
more, and ``_cache32``, which took 14 s more there, took 45 s both ways when
repeated. On Verilator the runs of the default build took 7 to 24 s and 8 to
28 s.

Sampler testbench
-----------------

The neighbor sampler is the one unit with a testbench of its own among the
units added for sampling (``dv/unit/sampler``, toplevel ``tb_abx_sampler``,
run ``unit_sampler``). The bench drives the walker's items, the job
contexts and aborts, answers pick-line reads from a memory model with
random latency, interleaved beats, pauses and lines answered with an error
on one beat or both, and holds back the edge beats at random. Expected picks come from two
references written from the specification: ``sample_ref`` with its own
Threefry-2x32-20, and ``randomgen_sampler`` on randomgen's ThreeFry. Both
are checked against the specification's block (key 0x2222222211111111,
counter (6, 7) gives 0x36E7F0AB, 0x20BA3A0B) and against each other.

Every test checks each beat (kind, tag, slot, ``pos``, ``first``,
``last``, count and ``split``, ``edge_num``, ``lane_edge``, ``run``, index
and weight words, error), that pick-line reads are line-aligned, that no two
reads in flight name one destination and every read returns, that a job
end leaves only with none of its reads outstanding, and that handshakes
hold. The events must satisfy hits + misses + merges = lookups and misses =
pick-line reads, and, on jobs not aborted, picks, replacements and lookups
equal the reference's counts.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - ``test_generator_against_randomgen``
     - 2,000 random blocks of the reference against randomgen, then nodes
       of degree near 2^32 with replacement, whose picks each bound u_i to
       one step, compared with randomgen's words, at fanouts 1, 63 and 64
       and seeds 0 and all ones
   * - ``test_floyd_against_independent``
     - degrees 0, 1, K - 1, K, K + 1 and 100,000 at fanouts 1, 2, 10, 63
       and 64 in both modes against the randomgen sampler, a walker error
       item and a job without sampling. The run must contain Floyd
       replacements, among them candidates equal to the other pick of the
       block and to an earlier replacement
   * - ``test_positions_distinct``
     - without replacement, every list has min(d, K) distinct positions in
       [0, d)
   * - ``test_zero_run_lengths``
     - degree-0 runs of 1 to 123,456 nodes at the start, middle and end of
       three jobs, one of them a weighted sum, each run's beat carrying the
       length of the walker's run
   * - ``test_chi_square_uniform``
     - 20,000 picks of each mode over 1,000 nodes of degree 97 at fanout
       20, uniform at p = 0.001 by SciPy's chi-square test
   * - ``test_pick_line_errors``
     - error responses on a sixth of a weighted job's lines, its failing
       picks carrying ERR_INDEX_READ or ERR_WEIGHT_READ, a job beside it and
       the same lines again in later jobs, clean. Two jobs reading the same
       lines at once, the first read of some failing, must each read the
       line
   * - ``test_abort_and_reset``
     - jobs of 100,000-edge hubs aborted at three points, with no pick
       formed more than 6 cycles after the abort, marker beats for the rest
       and a following job correct, then a reset with reads outstanding and
       beats queued, no valid or ready output during reset, an item held
       into the first edge after it, and new jobs on the same tags
   * - ``test_backpressure_rate``
     - fanout 20 with replacement on lines that hit, at least 1.8 picks per
       cycle at short and at 140 to 170-cycle latency, and on hubs whose
       picks each need a line at least 85% of the bound that 64 reads in
       flight set at the measured round trip
   * - ``test_random_jobs``
     - six rounds of 14 random jobs (fanouts 1, 2, 3 to 63 and 64, runs of
       degree 0, hubs, walker errors, weights in or beside the index array,
       line errors, aborts in the later rounds) under random latency,
       pauses, read limits and backpressure

``make test-unit_sampler`` measured 1.973 picks per cycle at fanout 20 with
replacement on lines that hit (``test_backpressure_rate``).
``unit_sampler_random_start`` runs ``test_floyd_against_independent`` and
``test_random_jobs`` on the simulator with the sampler's flops started from
random values.

Running
=======

The model's unit tests run under pytest (``make test-model``, on
``dv/model/tests``). Among them, ``test_sampling`` checks the model's
Threefry against randomgen and the specification's blocks and pick lists,
its picks against an independent sampler on randomgen, distinct positions
without replacement, that a sample depends only on the seed, the node and
the degree, that a sampled job gives the rows of an unsampled job over the
picked edges, the extension's check bits and mark, the 16-bit mask, errors
at the first failing pick in pick order, and ring pairs (a pair advancing
RING_HEAD by two and wrapping, a half-posted pair beside lower rings, a
pair in a two-entry ring, a marked slot alone, fetch errors on either and
both lines). ``test_sample_jobs`` checks the model's SAMPLE jobs: rows
against the test's sampler on randomgen for fanouts 1, 10 and 64 in both
modes at degrees 0, 1, K - 1, K, K + 1 and 100,000, distinct positions
without replacement, the rows' bursts, an aggregation job with the same
seed against a NumPy sum and mean over the neighbors that the SAMPLE rows
list, the op-5 cases of the descriptor check (two-entry ring included),
range and pick-line errors at the first failing pick in pick order, and the
pick counts. ``test_testbench_rings`` runs the testbench's ring and pair
handling, its pick-line read check, its random extensions and its SAMPLE
jobs against the model without a simulator.

The top-level tests are cocotb modules in ``dv/tests`` (``test_abx_main``,
``test_abx_rings``, ``test_abx_errors``, ``test_abx_ops``,
``test_abx_int8``, ``test_abx_perf``, ``test_abx_control``,
``test_abx_review``, ``test_abx_short_rows``, ``test_abx_dispatch``,
``test_abx_abort_reads``, ``test_abx_backpressure``, ``test_abx_usecases``,
``test_abx_random_mix``, ``test_abx_review_out``, ``test_abx_review_port``,
``test_abx_review_cases``, ``test_abx_counters_at_completion``,
``test_abx_reset_x``, ``test_abx_sampling``, ``test_abx_sampling_rates``,
``test_abx_sampling_limits`` and ``test_abx_sample_jobs``) with toplevel ``abx_tb_top``, the file lists
``rtl/abx_top.f`` and ``dv/tb/abx_tb.f`` and the Python path
``dv/tests dv/tb dv/model``. They are registered in ``dv/tests.mk`` and
``dv/tests_*.mk`` and run by ``make test``. The throughput test prints a line starting with
``THROUGHPUT`` with the measured beats per cycle, and does not fail on the
figure alone. The use-case module ``test_abx_usecases`` is registered in
``dv/tests_usecases.mk`` as one run per use case, and use
case 2 runs again on the 32 KB cache build (``top_usecase_2_cache32``). Each test
prints a line starting with ``USECASE`` with its figure and fails when the
figure misses the requirement. Figures without a requirement are printed on
lines starting with ``MEASURE``.

Every run of a build other than the default goes on the simulator only, as
do ``top_random_start`` (the simulator's random start),
``unit_sampler_random_start`` and ``top_node_rate``, which follows internal
slot nets of the top that the Verilator builds do not make public.
Twenty-six long runs of the default build go on Verilator only in CI, to
save processor time: the use-case runs other than ``top_usecase_2_cache32``,
the rate runs ``top_perf``, ``top_max_pooling_low_degrees``,
``top_short_row_rate``,
``top_short_row_rates`` and ``top_review_rmat_cold``, the sampling rate runs
``top_sampling_s1`` to ``_s3``, ``top_review_partial_row``,
``top_review_next_stream``, ``top_random_mix_four`` and the SAMPLE job runs
``top_sample_jobs_long_part1`` to ``_part3`` and ``top_sample_jobs_empty``.
The sampling rate limits (``top_sampling_limits``) and the soak cases
``top_random_mix_start1006``, ``_start1007`` and ``_abort_mean`` go on
Verilator only. Their entries name ``ci-verilator`` as their simulators. ``SIM_ALL=1`` adds
their simulator runs and ``make test-sim-extra`` makes those alone. On the
RTL of release 1.1 the twenty-three runs of that time passed on the
simulator (``make test-sim-extra``) and on Verilator (``make test-NAME
SIM=verilator``). ``top_usecase_3_cached``, ``top_usecase_2_degree_5`` and
``top_usecase_2_degree_8``, added since, have run on Verilator alone, in 36,
34 and 39 s of processor time. Every
``USECASE``, ``MEASURE`` and ``THROUGHPUT`` line and the simulated end time
of every test were the same on both, because the testbench counts cycles and
draws from fixed seeds. The rest of their logs differed only in the
simulators' own lines and in a wall-clock time that
``top_review_next_stream`` logs. None
of them expects an assertion to fire or checks unknown values. Every other
run goes on both simulators. Tests that fail for a reason listed in Known Issues are
named in ``dv/known_failures.txt`` with the message that they must fail
with, and are reported apart only while they fail with it.

``test_abx_sample_jobs`` (``dv/tests_sample_jobs.mk``) checks SAMPLE jobs
against the model and against ``SampleReference`` of ``dv/tb/abx_tb``, which
forms the picks on randomgen's ThreeFry and applies the error rules of
sampled jobs apart from the model. Each test checks records, every row and
the bytes between rows, strobes, descriptor-port reads (ring slots and
row-pointer lines exactly once, every pick line at least once and nothing
else) and no read left outstanding.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``test_sample_rows``
     - Fanouts 1, 10 and 64 in both modes over degrees 0, 1, K - 1, K,
       K + 1 and a hub of 100,000 edges, with runs of degree-0 nodes at the
       start, middle and end of each job and rows on and off the line grid,
       on two rings. The pick counts must equal the reference's, EDGES must
       equal PICKS, PICK_MISS the pick-line reads, and the feature, cache and
       index-stream counters must stay 0.
   * - ``test_sample_descriptor_check``
     - 18 op-5 descriptors: valid ones (one with relu, bypass 0, a NaN
       int8_scale and an unaligned weight_base), ext 0, sample 0, R != K,
       out_fmt FP32, BF16 and 3, fanout 0 and 65, wfrac, feat_rows 0,
       in_fmt 3, a reserved extension bit and a ring of two entries. Each
       INVALID record must carry the mask given by the check table and the
       job must write nothing.
   * - ``test_sample_then_aggregate``
     - A SAMPLE job, then a sampled sum, mean, max or min with the same
       seed, fanout and replace. The aggregation's rows must equal the
       model's bits and NumPy and SciPy over the neighbors that the written
       SAMPLE rows list.
   * - ``test_sample_errors``
     - Two out-of-range picked indices against the pick order, SLVERR on two
       pick lines against the pick order, and SLVERR on a row burst, each in
       its own SAMPLE job, beside clean jobs on the other rings. Records must
       name the first failing pick in pick order, rows after the failing
       node or burst must be untouched, no burst may start after the error
       response, and the pick counts must include the failing nodes.
   * - ``test_sample_abort``
     - Ring 0 is aborted once four bursts of an 800-node SAMPLE job have
       been taken. The record must count the rows in bursts answered OKAY,
       the rows must be a prefix, and a job posted after the abort must run
       once the ring is enabled again.
   * - ``test_sample_mix``
     - Eight SAMPLE jobs (one fenced, one with invalidate) among unsampled
       and sampled sum, weighted sum, mean, max and min jobs on FP32, BF16
       and INT8 features and two INVALID op-5 jobs, on four rings, with
       latency up to 150 cycles and pauses on 30% of cycles on every channel.
       EDGES, ROWS, PF_N, CACHE_LOOKUP, the beats and the pick counts are
       checked.
   * - ``test_sample_positions``
     - SAMPLE jobs over graphs in which the column index of edge e is e, so
       that word i of row n reads b + p_i. The five pick lists of the
       specification's table (seed 0x2222222211111111) must appear bit for
       bit. Fanouts 1, 10 and 64 in both modes over the degrees of
       ``test_sample_rows`` are also held to the sampling rule itself: d'
       picks before the pad, p_i = i without replacement up to K edges,
       distinct positions with p_i at most d - K + i above K, and every
       position inside its node.
   * - ``test_sample_empty_jobs``
     - A SAMPLE job and a sampled sum with node_count 0 beside a SAMPLE job
       of degree-0 nodes alone.

The first two tests run on both simulators as ``top_sample_jobs``, the next
five in ``top_sample_jobs_long_part1`` to ``_part3`` and the last in
``top_sample_jobs_empty``, these two on Verilator in CI.

Each requirement on SAMPLE jobs maps to the tests and runs below.

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Requirement
     - Test
     - Run
   * - both modes, fanouts 1, 10 and 64, degrees 0, 1, K - 1, K, K + 1
       and 100,000, against the model and the test's sampler
     - ``test_sample_rows``, ``test_sample_positions``
     - ``top_sample_jobs``, ``top_sample_jobs_long_part3``
   * - runs of degree-0 nodes at the start, middle and end of a job
     - ``test_sample_rows``, ``test_sample_empty_jobs``
     - ``top_sample_jobs``, ``top_sample_jobs_empty``
   * - a SAMPLE job, then an aggregation job with the same seed whose rows
       equal NumPy over the listed neighbors
     - ``test_sample_then_aggregate``
     - ``top_sample_jobs_long_part1``
   * - an out-of-range picked index, SLVERR on a pick line and on a row
       burst
     - ``test_sample_errors``
     - ``top_sample_jobs_long_part1``
   * - an abort inside a SAMPLE job
     - ``test_sample_abort``
     - ``top_sample_jobs_long_part2``
   * - SAMPLE jobs among every other kind of job, on all four rings
     - ``test_sample_mix``
     - ``top_sample_jobs_long_part3``
   * - SAMPLE jobs from the random job generator, at least three valid
       ones with picks, of both modes and two fanouts, in a run of two
       batches
     - ``test_random_mix``
     - ``top_random_mix`` and every other random mix of CI but the three
       soak cases (see Random job mixes)
   * - mutants on the lines that SAMPLE jobs added
     - rows m053 to m060 of ``dv/mutants/mutants.csv``
     - ``make mutants`` (``unit_gather_issue``, ``unit_writeback``,
       ``unit_csr_walker``)
   * - coverage of SAMPLE jobs and their counters
     - bin ``sample`` of ``cg_job.cp_op`` and its crosses, PICKS,
       PICK_REPLACE and PICK_LOOKUP exact and the pick-line identities in
       ``test_sample_rows``, ``test_sample_errors`` and ``test_sample_mix``
     - ``make coverage``, and the runs above

``test_abx_shared_groups`` (``dv/tests_shared_groups.mk``) covers short rows
of several nodes. ``test_shared_blocks_slot8``, ``_slot16`` and ``_slot32``
run sum, weighted sum and mean on FP32, BF16 and INT8 features into every
allowed output format, over degree lists that hold 0 to 9, k - 1, k, k + 1
and 2k - 1, runs of degree-1 nodes and hubs split at 64 edges. The test
fails unless the shared lane groups of the model place a block of every size
at every aligned position, and the model must give the same rows with and
without sharing. Rows, records, bursts and reads are checked against the
model, and the rows also against SciPy sums within the FP32 bound or NumPy
INT32 sums. Each of these also prints TREE_BUSY beside the number of lane
groups that the model forms with groups of one node and with shared groups,
which shows from outside whether groups were shared.
``test_index_range_in_shared_group`` and
``test_feature_slverr_in_shared_group`` fail a node that sits between two
neighbours in one shared group, ``test_abort_during_small_node_run`` aborts a
job of 4,000 nodes of degree 0 to 2, ``test_rows_per_line_strides`` writes
rows of 2 to 64 bytes at strides equal to the row and larger,
``test_jobs_meet_inside_output_lines`` starts each job's rows right after the
previous job's inside one line, and ``test_write_error_on_shared_line``
answers SLVERR on a line holding rows of several nodes. These runs go on both
simulators. The rate run ``top_short_row_rates`` goes on Verilator in CI.
It measures as
``test_max_pooling_low_degrees`` does, over 4,000-cycle windows (6,000 for
degree-1 rows) on a table that the cache holds, and also over the jobs whose
records arrived inside the window, because the EDGES counter counts ahead of
the tree by the work in flight. The figures are printed on ``MEASURE`` lines
and held to no target.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Case (``make test-top_short_row_rates``)
     - Figure
     - Window
     - Completed jobs
   * - sum, 16-element BF16 rows, Poisson degree 16
     - edges per cycle
     - 3.68
     - 3.67
   * - sum, 16-element BF16 rows, Poisson degree 8
     - edges per cycle
     - 3.39
     - 3.40
   * - mean, 16-element BF16 rows, Poisson degree 16
     - edges per cycle
     - 3.77
     - 3.64
   * - mean, 16-element BF16 rows, Poisson degree 8
     - edges per cycle
     - 3.38
     - 3.34
   * - max, 8-element FP32 rows, degree 1
     - rows per cycle
     - 0.74
     - 0.80
   * - sum, 8-element FP32 rows, degree 1
     - rows per cycle
     - 0.96
     - 0.95
   * - mean, 8-element FP32 rows, degree 1
     - rows per cycle
     - 0.96
     - 0.95

``test_abx_reset_x`` (run ``top_reset_x``) starts the design on the
simulator with every flop unknown and ``rst_n`` low from time 0, with the
handshake inputs low and every other input unknown. It fails if a valid,
ready or interrupt output is high or unknown during reset, or unknown in any
of the 64 idle cycles after the release. On Verilator the flops start from random
values instead, so that run checks only the idle levels out of reset. From the third cycle after the
release it also expects every RREADY and BREADY high and every valid output
and ``irq`` low. The outputs that still hold X are printed (the AR and W
payloads of idle channels). It then reads ID and VERSION.

``dv/regs/test_abx_regs_h.py`` (run ``regs_header``) checks
``sw/include/abx_regs.h`` against this specification. It reads the register
map, the field tables, the counter table, the SPLIT section, word 0 of the
descriptor, the descriptor extension, the descriptor check and the
completion record's mask from ``doc/interface.rst`` and compares them with
the values that the C compiler computes from the header (offsets of every
register, ring and counter, field shifts and masks, reset values of ID,
VERSION and SPLIT, counter indices including the six pick counters, the
extension's layout, mark word and reserved masks, the fanout limit, the 16
check bits and the mask field).
``test_registers_after_reset`` in ``test_abx_main`` reads VERSION as
0x00010100 (interface version 1.1) on the design.

Netlist runs
------------

``make netlist`` runs the synthesized top in the simulator with the
platform's standard-cell models (``*RVT*.v`` and ``empty.v`` of
``verilog/stdcell``, without timing) and the macro models of
``rtl/abx_macros_sim.f``. It takes the netlist of ``NETLIST_BUILD``
(``default`` unless given, or ``nocache``) from ``build/syn/BUILD/abx_top.v`` and synthesizes
the build first where the netlist is missing or older than the design. The
run is one simulation, every flop starting unknown, of
``test_reset_from_unknown`` first and then the tests of ``test_abx_main``
and ``test_abx_sampling`` named by ``NETLIST_FILTER``
(``test_registers_after_reset``, ``test_node_first_offset`` and
``test_sampled_short_job``). The testbench is compiled with ``ABX_NETLIST``
defined, which instantiates the top without parameters, and without the
cover modules of ``dv/tb/abx_tb.f``, which bind into the top's internals. The
design's own assertions are not in a netlist. It runs outside CI.

Soak runs
---------

``make soak`` runs ``test_random_mix`` outside CI for every seed of
``SOAK_SEEDS`` (numbers and ranges such as ``1001-1010``) on each build of
``SOAK_BUILDS`` (``default nocache`` unless given), on Verilator unless
``SOAK_SIM`` names the simulator. Besides the shipped builds, ``SOAK_BUILDS``
takes the parameter ends ``slots16``, ``slots128``, ``out32``, ``out256``,
``one_port`` and ``cache32``. A run has ``SOAK_BATCHES`` batches of
``SOAK_BATCH_JOBS`` jobs (6 and 8, four times the jobs of a CI run), and
``SOAK_FAULTS`` (0.5) of the batches are fault batches. The Verilator builds
are made first, one at a time, and then ``SOAK_JOBS`` runs go side by side
(``SOAK_BUILD=no`` takes the builds as they are). The simulator's seed, which
draws Verilator's random start, is the run's seed unless ``SOAK_START_SEED``
fixes it. ``build/soak/summary.txt`` gives the seed, start seed, result,
cycles, jobs, failing jobs and aborts, seconds, and sampled and SAMPLE jobs
of every run, with the first problem of a failed one, and the target fails
if any run failed. Its last line adds up the jobs and cycles of the runs
that finished and the jobs posted with sampling on, by mode and by the
fanout ends 1 and 64, leaving out jobs whose descriptor fetch or check was
made to fail. A seed is replayed alone with the same settings and
``SOAK_SEEDS`` set to it, and ``ABX_RANDOM_ONLY`` in the environment keeps
chosen jobs of it (see Random job mixes). Leaving jobs out moves every later
cycle, and with it the point that an abort cuts, so a replay of a failure
after an abort keeps the batches up to the abort whole.

The table gives the soak runs made on Verilator, and on the simulator with
``SOAK_SIM`` set to it (``$(SIM_MAIN)``), at the default size unless a row
names another build, on a machine shared with other work. Every passing run
of the default size took 28,544 to 54,283 cycles for its 48 jobs, and a seed
gives the same cycle count on both simulators. Three
failures came from errors of the test, since corrected (a failed job cut by
an abort, a job dispatched after the abort, and the model's index lines for a
failed first row pointer), and their seeds were run again. The rows with
SOAK_START_SEED=1 gather several invocations.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run
     - Result
   * - ``make soak SOAK_BUILDS=default SOAK_SEEDS=1001-1010 SOAK_JOBS=2``
     - 7 of 10 seeds pass in 2,899 run-seconds. 1004, 1006 and 1007 fail at
       time zero from the random start, before the testbench gave the reset
       an edge of its own
   * - ``make soak SOAK_BUILDS=nocache SOAK_SEEDS=1001-1010 SOAK_JOBS=1``
     - 6 of 10 seeds pass in 2,764 run-seconds. 1004, 1006 and 1007 fail at
       time zero, and 1009 lost the tail of a zero row beside an abort of
       another ring, which normalization's fix below mends
   * - ``make soak SOAK_BUILDS=default SOAK_SEEDS="1004 1006 1007 1011 1012
       1013" SOAK_START_SEED=1``
     - 5 of 6 seeds pass. 1013 lost the tails of two zero rows in the same
       way
   * - ``make soak SOAK_BUILDS=nocache SOAK_SEEDS=1004 SOAK_START_SEED=1``
     - passes
   * - ``make soak SOAK_BUILDS=default SOAK_SIM='$(SIM_MAIN)'
       SOAK_SEEDS="1001 1002"``
     - both pass, in 660 and 711 s
   * - ``make soak SOAK_BUILDS=nocache SOAK_SIM='$(SIM_MAIN)'
       SOAK_SEEDS=1009``
     - fails as on Verilator, with the same cycle count (29,645)
   * - ``make soak SOAK_BUILDS=nocache SOAK_SEEDS=1009`` and ``make soak
       SOAK_BUILDS=default SOAK_SEEDS=1013 SOAK_START_SEED=1``, after
       normalization's output stage clears its row skip at every row start
     - both pass, in 29,857 and 29,545 cycles
   * - ``make soak SOAK_BUILDS=default SOAK_SEEDS="3015 3026"``, ``make soak
       SOAK_BUILDS=cache32 SOAK_SEEDS=3201`` and the same cache32 seed on the
       simulator with ``SOAK_BATCHES=3``, after normalization takes an abort
       only as a node starts
     - all pass, in 42,178, 52,500 and 61,940 cycles on Verilator and in
       23,797 cycles for the three batches on the simulator

The runs below use seeds from 3001, of which CI runs only 3015 (in
``top_random_mix_abort_mean``), with the start seed following each seed. Each
invocation also had ``SOAK_BUILD=no`` after ``make soak-builds`` and a
``SOAK_DIR`` of its own. The testbench gave the reset an edge of its own
before these runs, so no random start fails at reset. The generator drew the all-ones sampling seed as 1 << 64 (held as 0
by the descriptor) in the runs of seeds 3001 to 3008 and correctly after
them. A seed draws the same jobs on every build. Every passing run took
30,249 to 70,350 cycles for its 48 to 54 jobs, every run drew sampled jobs
of both modes, and a seed gave the same cycle count on both simulators. Five
seeds (3013, 3018, 3025, 3028 and 3029, in seven runs) drew no SAMPLE job.
The invocation for seeds 3009 to 3024 was stopped after seed 3018 of the
default build so that 3015 could be replayed, and the cache-less build was
run again alone. In all, 70 Verilator runs took 5,215 run-seconds. The 68
that finished ran 3,434 jobs in 3,050,923 cycles, and the 70 posted 1,130
sampled aggregation jobs (with sampling on, counted as in the summary's
last line) and 150 SAMPLE jobs, 648 of them with replacement and 632
without, with K = 1 in 225 and K = 64 in 144. Four runs failed, all from the
fault of mean rows after an abort that cut an INT8 mean job (see Known
Issues), two of them through normalization's assertion
``FactorsOutnumberEntries`` before the run's end. No run hung.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run
     - Result
   * - ``make soak SOAK_BUILDS=default SOAK_SEEDS=3001-3008 SOAK_JOBS=2``
     - all 8 pass, 412 jobs in 315,373 cycles, 148 sampled and 24 SAMPLE
       jobs (81 with replacement, 91 without, K = 1 in 29, K = 64 in 20)
   * - ``make soak SOAK_BUILDS="default nocache" SOAK_SEEDS=3009-3024
       SOAK_JOBS=2``, stopped after seed 3018 of the default build
     - 9 of 10 pass, 512 jobs in 389,647 cycles, 164 sampled and 25 SAMPLE
       jobs (81 and 108, K = 1 in 33, K = 64 in 24). 3015 writes mean rows
       wrong after an abort
   * - ``make soak SOAK_BUILDS=nocache SOAK_SEEDS=3009-3024 SOAK_JOBS=1``
     - all 16 pass, 814 jobs in 650,036 cycles, 270 sampled and 38 SAMPLE
       jobs (142 and 166, K = 1 in 58, K = 64 in 37)
   * - ``make soak SOAK_BUILDS="slots16 one_port out32 cache32"
       SOAK_SEEDS=3201-3204 SOAK_JOBS=1``
     - 15 of 16 pass, 745 jobs in 822,946 cycles, 226 sampled and 26
       SAMPLE jobs (144 and 108, K = 1 in 39, K = 64 in 27). On ``cache32``
       seed 3201 normalization's assertion ``FactorsOutnumberEntries``
       fires about 800 cycles after the abort of batch 2
   * - ``make soak SOAK_BUILDS=default SOAK_SEEDS=3019-3030 SOAK_JOBS=1``
     - 11 of 12 pass, 604 jobs in 543,503 cycles, 214 sampled and 25 SAMPLE
       jobs (132 and 107, K = 1 in 47, K = 64 in 23). 3026 writes mean rows
       wrong after an abort
   * - ``make soak SOAK_BUILDS="slots128 out256" SOAK_SEEDS=3201-3204
       SOAK_JOBS=1``
     - 7 of 8 pass, 347 jobs in 329,418 cycles, 108 sampled and 12 SAMPLE
       jobs (68 and 52, K = 1 in 19, K = 64 in 13). On ``slots128`` seed
       3201 ``FactorsOutnumberEntries`` fires after the same abort as on
       ``cache32``
   * - ``make soak SOAK_BUILDS=default SOAK_SIM='$(SIM_MAIN)' SOAK_SEEDS="3001
       3015"`` and ``make soak SOAK_BUILDS=nocache SOAK_SIM='$(SIM_MAIN)'
       SOAK_SEEDS=3009``
     - 3001 and 3009 pass, in 117 and 145 s, and 3015 fails as on Verilator,
       all with Verilator's cycle counts
   * - ``make soak SOAK_BUILDS=default SOAK_SIM='$(SIM_MAIN)'
       SOAK_SEEDS=3026``
     - fails as on Verilator, in 53,137 cycles and 136 s
   * - ``make soak SOAK_BUILDS=default SOAK_SIM='$(SIM_MAIN)' SOAK_SEEDS=3015
       SOAK_BATCHES=3`` with ``ABX_RANDOM_ONLY`` set to batches 0 and 1
       whole and job 2.4
     - fails as on Verilator in 14,975 cycles, the run of
       ``top_random_mix_abort_mean``
   * - ``make soak SOAK_BUILDS=cache32 SOAK_SIM='$(SIM_MAIN)'
       SOAK_SEEDS=3201 SOAK_BATCHES=3``
     - fails in 23,797 cycles. ``FactorsOutnumberEntries`` fires and the
       BF16 mean job 26615 writes two rows at half their value

The runs below were made on the release RTL (``0fbb58e``) with seeds from
5001, none of them used before, and the start seed following each seed. Each
invocation had ``SOAK_BUILD=no`` after ``make soak-builds`` and a
``SOAK_DIR`` of its own. All 257 runs pass, and none hung or fired an
assertion. The 256 runs of seeds 5001 to 5032, 32 on each of the eight
builds, ran 13,112 jobs in 10,573,700 cycles and 15,180 run-seconds, with 48
to 54 jobs and 25,427 to 75,355 cycles a run. They posted 4,288 sampled
aggregation jobs and 760 SAMPLE jobs (2,720 with replacement and 2,328
without, K = 1 in 896, K = 64 in 616), and seed 5020 drew no SAMPLE job. In
the fault batches 2,770 jobs ended with a status other than OK, 617 of them
cut by an abort. On ``out256`` every seed took exactly the cycles of the
default build, so the default limit of 192 reads outstanding never held a
read back in this mix and that end adds nothing to the default build here.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run
     - Result
   * - ``make soak SOAK_BUILDS=slots128 SOAK_SEEDS=3201``
     - passes, 51 jobs in 65,877 cycles and 230 s. ``FactorsOutnumberEntries``
       no longer fires after the abort of batch 2
   * - ``make soak SOAK_BUILDS=slots128 SOAK_SEEDS=5001-5004 SOAK_JOBS=1``
     - all 4 pass, 206 jobs in 178,074 cycles
   * - ``make soak SOAK_BUILDS="default nocache" SOAK_SEEDS=5001-5004
       SOAK_JOBS=1``
     - all 8 pass, 412 jobs in 364,642 cycles
   * - ``make soak SOAK_BUILDS="slots16 out32 out256" SOAK_SEEDS=5001-5004
       SOAK_JOBS=1``
     - all 12 pass, 618 jobs in 586,004 cycles
   * - ``make soak SOAK_BUILDS="one_port cache32" SOAK_SEEDS=5001-5004
       SOAK_JOBS=2``
     - all 8 pass, 412 jobs in 390,635 cycles
   * - ``make soak SOAK_BUILDS="default nocache slots16 slots128 out32 out256
       one_port cache32" SOAK_SEEDS=5005-5006 SOAK_JOBS=2``, then the same
       with ``SOAK_JOBS=3`` for each pair of seeds from 5007-5008 to
       5031-5032
     - all 224 pass, 11,464 jobs in 9,054,345 cycles and 11,577 run-seconds

Formal proofs
=============

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal`` at small
sizes and fails unless every run reports PASS. A failed, undecided or
unfinished run, or one whose status is missing, fails the target. The runs
go side by side in a sub-make of ``FORMAL_JOBS`` (4) job slots, which
SymbiYosys also takes for each solver it starts, so no more than four solvers
run at once. The target prints each run's status and wall time. One run of
``make formal FORMAL_JOBS=3`` on a shared machine of 8 cores, at a load
average of about 10 to 15, took 3 minutes 49 seconds, and 4 minutes 58
seconds of processor time in all, with the earlier 14-cycle run of the pick
path. The wall times in the table below are from that run, except those of
``sampler_picks`` and ``pick_queue``. An earlier run of the target without
``rd_mgr_five_clients``, at four job slots and a load average of about 40,
took 13 minutes 34 seconds and 5 minutes 3 seconds of processor time.
``make ci`` gives the target one job slot per run and was not timed with the
nine runs.

``make formal-cover`` runs the cover tasks, which search for the cycle at
which each harness first wraps its queues and tables. The pick path's cover
task (``sampler_picks_cover``, about 45 seconds) searches for the tracked
pick leaving. It is not part of ``make formal`` or of ``make ci``.

Each harness instantiates one unit and drives its inputs freely, under only
the rules that the unit's neighbours keep. One request, reorder entry, line
or target is picked by a free input held for the whole run (or by a free
choice at allocation), and shadow state follows that one alone, so a
property shown for it holds for every one. The assertions are immediate
assertions in the harness. Every property of the table below also runs as a
concurrent assertion in simulation, in the unit's RTL or in a checker that
``dv/formal/abx_neighbor_reorder_sva.sv``,
``dv/formal/abx_feature_cache_bank_sva.sv``,
``dv/formal/abx_sampler_gen_sva.sv`` and ``dv/formal/abx_sampler_sva.sv``
bind into the unit. The checkers are listed in ``dv/tb/abx_tb.f`` and in the
unit file lists of the reorder buffer, the feature cache and the sampler, so
they run in every unit and top-level test of those units. The sampler's
checkers also follow aborted jobs, whose remaining picks may be dropped, and
check at every job end that no pick of the job is left. They keep their own shadow of the unit's inputs, for every entry
and line rather than one picked one.

Runs
----

.. list-table::
   :header-rows: 1
   :widths: 20 16 26 14 12 12

   * - Run
     - Module
     - Size
     - Engine
     - Depth
     - Wall time
   * - ``rd_mgr_feature``
     - ``abx_axi_rd_mgr``
     - 8 IDs, 2 clients, 1 beat, 1-bit addresses and destinations
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 1)
     - 35 s
   * - ``rd_mgr_descriptor``
     - ``abx_axi_rd_mgr``
     - 8 IDs, 2 clients, 2 beats, 1-bit addresses and destinations
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 1)
     - 33 s
   * - ``rd_mgr_five_clients``
     - ``abx_axi_rd_mgr``
     - 8 IDs, 5 clients padded to 8, 2 beats, 1-bit addresses and
       destinations
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 1)
     - 23 s
   * - ``neighbor_reorder``
     - ``abx_neighbor_reorder``
     - 16 entries, 8 slots, 2 ports
     - abc bmc3
     - 8 cycles
     - 100 s
   * - ``neighbor_reorder_facts``
     - ``abx_neighbor_reorder``
     - 16 entries, 8 slots, 2 ports, 1 bit of line and of slot facts
     - abc bmc3
     - 7 cycles
     - 79 s
   * - ``feature_cache_bank``
     - ``abx_feature_cache_bank``
     - 8 KB build (2 sets of 8 ways), 32 lines, 8 MSHRs
     - abc bmc3
     - 12 cycles
     - 37 s
   * - ``feature_cache_bank_data``
     - ``abx_feature_cache_bank``
     - as above, 2 bits of line data
     - abc bmc3
     - 11 cycles
     - 39 s
   * - ``sampler_gen``
     - ``abx_sampler_gen``
     - fanout up to 8, degree below 16, Threefry words free
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 9)
     - 58 s
   * - ``sampler_picks``
     - ``abx_sampler``
     - 4 lines, 4-entry pick queue, 2-entry miss queues, generator cut,
       aborts free
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 1)
     - 46 s
   * - ``pick_queue``
     - ``abx_fifo``
     - the sampler's pick queue as built: 256 entries of 119 bits in a RAM
       of four 128x64 macros, fixed head
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 1)
     - 3 s

The generator's run is unbounded. Its harness replaces the Threefry
pipeline by one register and leaves the two words of every block free, so
the proof holds for every sequence of words. Floyd's argument does not depend
on the words, and range and distinctness follow from the multiply's bound
``floor(u * m / 2^32) < m``, which the proof covers for every u. The
harness keeps its own copy of the node sequencer and of the picks that have
reached the Floyd stage, and states that the generator's sequencer and pick
set agree with them.

The pick path run is unbounded. Its harness lists every pick held in the
unit, oldest first: the output buffer, the beat stage, the pick queue from
its head (a head whose first pick has left holds only its second), and the
lookup's stages b and a. It states that each holds at most two picks, that
the queues' pointers agree with their counts, that the output buffer and
the beat stage together never hold more than four beats, and that a split
weighted pair waits in stage a only while the generator holds the pair. For
every job not yet aborted, the picks listed equal the picks that entered
less those that left, and the tracked pick sits in that list behind exactly
as many picks of each such job as the harness counts ahead of it. With
these the induction closes at k = 1. Once a job is aborted its picks may be
dropped anywhere, so the harness stops following that job's counts and lets
a tracked pick of it go. It follows the job again once the abort is gone and
the unit holds none of the job's picks, so a job tag used again after an
abort is in the proof. The wall times of this run and of ``pick_queue``
are from ``make formal FORMAL_RUNS="sampler_picks pick_queue"
FORMAL_JOBS=1``, on a machine shared with other work, and the other runs
were not made again. The 14-cycle bounded run that ``sampler_picks``
replaces took 112 seconds. Without the invariants, abc pdr had not
converged on the earlier harness after 15 minutes.

At 4 entries the pick queue is built in flops, while the sampler's own
256-entry queue is a RAM behind two output registers. The run
``pick_queue`` proves that form alone at its full size. One entry is
tracked from its push, and the invariants place it in an output register,
in the RAM read in flight or in the macro models, at the place that the
entries ahead of it give. The RAM form can hold entries while it shows no
head (a word in flight from the RAM), which the form in flops never does, so
the pick path with that timing is covered by the sampler's checker in
simulation and not by the two proofs. With a 35-entry queue, the smallest
that is built as a RAM, the induction step of the pick path harness had not
finished after 25 minutes with bitwuzla or with yices, so the harness takes
only the queue in flops.

The read manager's runs are unbounded. The harness states invariants that
hold in every reachable state: every ID lies in exactly one place (never
used, the free list, the address queue, outstanding, or the return stage
after its last beat), the in-use count equals the IDs handed out less the
free list, the queues' pointers agree with their counts, and the ID table
holds the picked request's destination from its take to its answer and no
other in-flight ID holds it. These make the proof close after one step of
induction. At 16 IDs the induction step did not finish within five minutes
and is not run. The run ``rd_mgr_five_clients`` takes the descriptor
instance's five clients and two beats, so the grant's wrap from the fifth
client to the first and the three padded inputs are part of the proof. The
harness states there that the grant stays below the number of clients.

The depth of a bounded run counts clock cycles from the reset cycle, so a
property holds on every trace of that length and is unchecked beyond it. The
reorder buffer and the bank are bounded because abc pdr did not converge
within ten minutes on their earlier, smaller harnesses, and k-induction would
need invariants on the array contents that the harnesses do not state. Their
line data and slot facts are checked in runs of their own, because the data
paths made each cycle of the search two to three times slower. The cover tasks of ``make formal-cover`` search for the first cycle at
which each queue and table of a harness wraps. Where the table below gives
"after N", the search had covered every trace up to cycle N without reaching
the wrap and was stopped, so the wrap comes later than N. None of the bounded
runs reaches a full wrap of every queue and table of its harness, which the
known issues list.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Wrap
     - Harness
     - First cycle
     - Within the proof
   * - an entry allocated a second time and popped (16 entries, 2-beat
       output buffer)
     - reorder buffer
     - after 9
     - no
   * - a slot's facts written a second time and its last entry popped
       (8 slots)
     - reorder buffer
     - after 9
     - no
   * - an MSHR allocated a second time (8 MSHRs, 4-entry queue)
     - feature cache bank
     - 13
     - no
   * - a hit after a clear
     - feature cache bank
     - 14
     - no
   * - an errored fill delivered to its target
     - feature cache bank
     - 9
     - yes
   * - a fill into a set whose 8 ways are all valid (an eviction)
     - feature cache bank
     - after 24
     - no
   * - the tracked pick leaving after more than 4 pushes into the 4-entry
       pick queue
     - pick path
     - 10
     - yes (unbounded)
   * - the tracked pick leaving after another job was aborted
     - pick path
     - 10
     - yes (unbounded)
   * - the tracked pick leaving in a job followed again after its abort
     - pick path
     - 10
     - yes (unbounded)

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 48 22 30

   * - Property
     - Run
     - Simulation assertion
   * - an ID is issued only while free and in range, and no ID is in use
       when idle
     - ``rd_mgr_*``
     - ``IdIssuedTwice``, ``IdInRange``, ``IdleNoneIssued`` (RTL)
   * - an ID is issued only with its destination reserved, and every return
       answers that destination once per beat
     - ``rd_mgr_*``
     - ``TakeFreeId``, ``IssueReserved``, ``AnswerToReserved`` (RTL)
   * - a taken request finds a free ID and a place in the address queue
     - ``rd_mgr_*``
     - ``IdForEveryTake``, ``RoomForEveryTake`` (RTL)
   * - ready is offered to one client at a time, and the grant never names
       a padded input
     - ``rd_mgr_*``
     - ``TwoClientsReady``, ``GrantBeyondClients`` (RTL)
   * - every R beat is answered in the next cycle, and nothing else is
       answered
     - ``rd_mgr_*``
     - ``AnswerEveryBeat`` (RTL)
   * - entries retire in allocation order, none twice and none beyond what
       was allocated, and none pops before ``retired_count`` has counted it
     - ``neighbor_reorder``
     - ``RetireOutOfOrder``, ``RetireBeyondAllocation``,
       ``RetireLanesFromZero`` (RTL), ``RetireFacts``
   * - no entry retires before it is written (a marker at once)
     - ``neighbor_reorder``
     - ``RetireUnwrittenEntry`` (RTL)
   * - the oldest entry, once written (a marker once allocated), waits at
       most one cycle to be taken while the consumer is ready
     - ``neighbor_reorder``
     - ``HeadRetireLate`` (RTL)
   * - once an entry and every older unreleased entry are written (or
       markers), the entry is released within 3 + d/2 cycles in which the
       consumer is ready, d being its distance from the oldest unreleased
       entry at that time
     - ``neighbor_reorder``
     - ``RetireBound``
   * - every popped lane carries its own entry's kind, byte count, slot and
       last flag, the line and error written for it (data entries), and the
       facts written for its slot
     - ``neighbor_reorder_facts``
     - ``RetireFacts``
   * - a slot is freed exactly with the pop of its last entry, and the free
       names that slot
     - ``neighbor_reorder_facts``
     - ``SlotFreeOnLast``
   * - at most one live MSHR per line
     - ``feature_cache_bank``
     - ``OneMshrPerLine`` (RTL)
   * - a merge joins a live MSHR of its own line, never a released one
     - ``feature_cache_bank``
     - ``MergeLive``, ``MergeOwnLine`` (RTL)
   * - an errored fill writes neither the tag nor the data array
     - ``feature_cache_bank``
     - ``ErroredFillWrite`` (RTL)
   * - every request is answered exactly once, by a hit, a target of the
       MSHR it joined, or a non-allocating read of its own line
     - ``feature_cache_bank``
     - ``AnswerOnce``, ``PushPending``, ``DeliverJoinedTarget`` (RTL)
   * - a target is delivered before its MSHR is released
     - ``feature_cache_bank``
     - ``ReleaseAfterDelivery`` (RTL)
   * - a hit never carries an error, and a target carries the error of its
       own fill
     - ``feature_cache_bank``
     - ``HitFilledLine``, ``TargetOwnFill``
   * - once the bank is idle no fill read is outstanding and no request
       waits, so a clear loses nothing
     - ``feature_cache_bank``
     - ``IdleNothingPending``
   * - a hit carries its line as last filled since the last clear, and a
       target the line of its own fill
     - ``feature_cache_bank_data``
     - ``HitFilledLine``, ``TargetOwnFill``
   * - every pick of a node lies in [0, d), and without replacement no two
       picks of a node are equal
     - ``sampler_gen``
     - ``PickInRange``, ``PickDistinct``
   * - for every job while it is not aborted, no pick leaves that did not
       enter, and every pick that enters the lookup leaves at most once, in
       entry order, as a beat lane with its own edge, position, job and
       slot, with no later pick ahead of it and no older pick left behind it
     - ``sampler_picks``
     - ``PickOrder``, ``PickLost``
   * - the pick queue offers room exactly while it holds fewer than 256
       entries, never pops while empty, and pops every entry once, in push
       order and unchanged
     - ``pick_queue``
     - ``Overflow``, ``Underflow``, ``CountsAgree`` (RTL), ``PickOrder``

The read manager's invariants are aids to the induction on the unit's
internal state and run only in the proof.

Harness rules
-------------

The harnesses keep these rules of the neighbouring units:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Rules
   * - read manager
     - A request holds its address and destination until taken. Memory
       returns only IDs that are outstanding, and the beats of a burst in
       order with RLAST on the last. The picked request is the only one with
       its address and its destination.
   * - reorder buffer
     - Allocation lanes are filled from lane 0 and stay within the free
       count kept from ``retired_count``, as gather issue keeps it. Rows are
       at most 64 bytes. Only allocated, unwritten data entries are written,
       each once, and port p writes entries of parity p. A cache write holds
       until taken. An entry belongs to the slot of the entry allocated
       before it, or to the next slot if that entry was its slot's last.
       Slot facts are written for one slot a cycle in ring order, no later
       than the cycle that allocates the slot's first entry, and a slot is
       written again only after its last entry has popped.
   * - feature cache bank
     - Requests stay within the queue room. The harness uses 32 lines of
       bank 0, 16 in each set. Fill returns come only for fill reads issued
       and not yet returned, at most one per MSHR in a cycle, and carry the
       line's data, which changes at every clear. The hold stays asserted
       until the clear, which comes only while the bank is idle and nothing
       is pushed. The picked request is the only one with its entry number,
       and its line is the picked line. The cover task also holds every
       ready input asserted and the port-1 drain off, which only shortens
       the search for its traces.
   * - generator
     - Items hold until taken. A node has d below 16 and d' as the walker
       forms it from d, K and replace, and every job has a fanout K of 1 to
       8, held for the run. Aborts are free.
   * - pick path
     - Blocks hold until taken, carry picks only on nodes, at most two from
       an even position, and stay within the fanout of 64. Edge bases and
       offsets are below 64 and the index and weight bases below 4096, so
       picks share lines often. Each line returns its two beats once, after
       its request. Aborts of every job come in any pattern.
   * - pick queue
     - Pushes, their data and pops are free.

Planted faults
--------------

Each run was also made once on a copy of the RTL with a planted one-line
fault, and failed:

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Run
     - Fault
     - Failed property
   * - ``rd_mgr_feature``
     - ``accept`` no longer waits for a free ID
     - the induction step fails on the ID placement invariant, and a bmc
       run of the same harness fails it at cycle 11
   * - ``rd_mgr_descriptor``
     - an ID is released on every beat instead of the last
     - the induction step fails on the ID placement invariant, and a bmc
       run of the same harness fails no ID in use when idle at cycle 6
   * - ``neighbor_reorder``
     - a retire lane no longer needs its entry valid
     - never beyond what was allocated (cycle 3)
   * - ``neighbor_reorder_facts``
     - the read stage takes each lane's data from the next bank
     - every popped lane carries its own line (cycle 5)
   * - ``feature_cache_bank``
     - an errored fill asks for the array write like an OKAY one
     - an errored fill writes neither array (cycle 8)
   * - ``feature_cache_bank``
     - a lookup that saw an MSHR merges without checking it is still live
     - a merge joins a live MSHR (cycle 9)
   * - ``rd_mgr_five_clients``
     - the grant steps to the next input while no client is valid
     - the grant stays below the number of clients, in the induction step
       and in a bmc run at cycle 4 (the two-client runs cannot see this
       fault, because their grant wraps at two)
   * - ``rd_mgr_five_clients``
     - the ID table records the next input's number as a taken request's
       client
     - the induction step and a bmc run (at cycle 3) fail on the invariants
       that tie the picked request's table entry to its address queue entry
   * - ``rd_mgr_five_clients``
     - the AR address is taken from the client four inputs away
     - the induction step fails on the address queue invariant of the
       picked request, and a bmc run fails it at cycle 3
   * - ``rd_mgr_five_clients``
     - the last beat of a read is not answered
     - every beat is answered in the next cycle, in the induction step and
       in a bmc run at cycle 6
   * - ``sampler_picks``
     - the second beat of a split pair takes its lane's edge from the
       pair's first pick
     - the induction step fails on the tracked pick's place in the list
   * - ``sampler_picks``
     - the beat former never keeps the second pick of a split pair
     - the induction step fails on the count of picks held for a job not
       aborted
   * - ``sampler_picks``
     - the lookup drops the picks of every job while any job is aborted
     - the induction step fails on the count of picks held for a job not
       aborted
   * - ``pick_queue``
     - the second output register takes the push instead of the word
       returning from the RAM
     - the induction step fails on the tracked entry's place, and a bmc run
       fails it at cycle 6
   * - ``pick_queue``
     - a push goes past the RAM while the RAM holds entries
     - the induction step fails on the tracked entry's place, and a bmc
       run fails the output registers' bound at cycle 5
   * - ``pick_queue``
     - a pop with both output registers full leaves the popped head in
       place
     - the induction step fails on the tracked entry's place, and a bmc run
       fails it at cycle 3

``make ci`` runs the steps formal, mutants, lint, elab, test, coverage and
coverage-target. Each step records its exit code, log, wall time and
processor time in ``build/ci/STEP``, so a failing step never stops the
others. The top's Verilator build and its runs go to a make of their own that
shares the job slots, because a single make starts a run whose build is still
in progress only after it has started every other job. The longest runs
start first, longest first (``LONG_RUNS`` in the ``Makefile``), so that none
is left to run alone at the end. These are the simulator runs of over about
four minutes in the make for everything else, and the runs that CI makes on
Verilator alone in the top's own make, where they start once its build is
done. The mutation step makes the
unmutated runs of its tests on the simulator in ``build/test`` itself, all
of them before any mutated copy, and the test step takes them as its own, so
each is made once. The models of
the reduction tree's two unit harnesses are compiled by Verilator without
optimization, because their builds take far longer than their runs. Their
coverage data is the same as with the optimized models. The top and every
other unit keep Verilator's default optimization.

Every run and Verilator build writes its processor time (user and system, as
the shell's ``times`` gives it) into a file ``cpu`` beside ``seconds``. The run
closes with a table of the steps, their wall and processor times and the
longest jobs, a line with the processor time of the whole run, of the runs on
each simulator and of the Verilator builds, and a ``N passed, N failed`` line
that counts every test and every other step. The mutation step's processor
time includes the unmutated runs that it makes for the test step. A step that
fails for a reason listed in Known Issues can be named in
``dv/known_failures.txt`` as run ``ci`` with the step's name.

CI is bound by processor time rather than by its longest run. On 8 cores the
half-hour aim leaves 14,400 s of processor time. By the wall times of the
last full run, the top-level runs on the simulator take most of it. The jobs
below were measured by their own commands on a shared 8-core machine at a
load average of 15 to 19, with ``VERILATOR_BUILD_JOBS=2``.

.. list-table::
   :header-rows: 1
   :widths: 46 30 12 12

   * - Job
     - Target
     - Processor s
     - Wall s
   * - Verilator build of ``abx_tb_top``, default build
     - ``make test-top_perf SIM=verilator``
     - 923
     - 821
   * - Verilator run of ``top_perf``
     - ``make test-top_perf SIM=verilator``
     - 149
     - 292
   * - simulator run of ``top_rings``
     - ``make test-top_rings``, simulator only
     - 117
     - 181
   * - Verilator build of ``abx_reduce_harness``, optimized
     - ``make test-unit_reduce_norm SIM=verilator``
     - 622
     - 731
   * - the same build without optimization
     - the same, as ``make ci`` now builds it
     - 380
     - 440
   * - Verilator run of ``unit_reduce_norm``, optimized and not
     - ``make test-unit_reduce_norm SIM=verilator``
     - 31, 77
     - 47, 93
   * - Verilator build of ``abx_norm_harness``, optimized and not
     - ``make test-unit_norm SIM=verilator``
     - 271, 202
     - 326, 248
   * - Verilator run of ``unit_norm``, optimized and not
     - ``make test-unit_norm SIM=verilator``
     - 18, 35
     - 41, 59
   * - the nine simulator runs that the mutation step makes, together
     - ``make test-unit_reduce_norm`` and the other eight, simulator only
     - 342
     - 642
   * - ``lint-default``, ``elab-default``
     - ``make lint-default``, ``make elab-default``
     - 75, 6
     - 79, 7

The first twenty runs that CI makes on Verilator alone were measured on
the RTL before release 1.1's last timing fixes on both simulators with ``make build/test/NAME/SIM``, two or three
runs at a time beside other work on the shared 8-core machine, at load
averages of 7 to 20. Together they took 2,048 s of processor time on the
simulator and 689 s on Verilator. On these runs Verilator takes a third of
the simulator's time on average (a fifth to three fifths per run), because
the Python testbench and models take the same time on both. The move should
take about 1,360 s off a clean run, whose processor time was 23,438 s before
it. The machine was faster than in the earlier measurements of Known Issues.
The simulator run of ``top_ops_part1`` took 50 s of processor time beside
these runs against 88 to 134 s there, so in a run as slow as the 23,438 s
one the saving may be up to 2.6 times larger (about 3,500 s). The first clean
``.ci/run`` of release 1.1, with twenty-three runs on Verilator alone, took
19 min 43 s and 7,864 s of processor time, 4,110 s of it in 128 runs on the
simulator, on a machine as fast as in these measurements (see Known Issues,
CI run time).

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Run
     - Simulator, processor s
     - Verilator, processor s
   * - ``top_sampling_s1``
     - 196
     - 50
   * - ``top_short_row_rates_part2``
     - 177
     - 47
   * - ``top_usecase_6``
     - 176
     - 52
   * - ``top_usecase_3``
     - 174
     - 71
   * - ``top_usecase_1_bypass``
     - 167
     - 64
   * - ``top_usecase_2``
     - 153
     - 36
   * - ``top_short_row_rates_part1``
     - 149
     - 67
   * - ``top_sampling_s2``
     - 142
     - 44
   * - ``top_usecase_1_cached``
     - 140
     - 70
   * - ``top_review_rmat_cold``
     - 123
     - 24
   * - ``top_short_row_rate_part2``
     - 107
     - 34
   * - ``top_review_next_stream``
     - 95
     - 20
   * - ``top_short_row_rate_part1``
     - 82
     - 34
   * - ``top_sampling_s3``
     - 41
     - 17
   * - ``top_sample_jobs_long_part1``
     - 29
     - 13
   * - ``top_random_mix_four``
     - 26
     - 12
   * - ``top_sample_jobs_long_part3``
     - 23
     - 11
   * - ``top_sample_jobs_long_part2``
     - 18
     - 11
   * - ``top_review_partial_row``
     - 16
     - 5
   * - ``top_sample_jobs_empty``
     - 13
     - 8
   * - together
     - 2,048
     - 689

On the RTL of release 1.1 all twenty-three runs were made again, three at a
time at a load average of about 12. They took 1,981 s of processor time on
the simulator (``make test-sim-extra``) and 813 s on Verilator (``make
test-NAME SIM=verilator`` for each), beside 442 s for the Verilator build of
the top.

A build other than the default needs its own Verilator build of the top,
which took 524 s of processor time (759 s wall, ``VERILATOR_BUILD_JOBS=2``)
at 16 slots, and 405 s (165 s wall, three jobs, at a load average of about
2) for the default build. On the simulator the longest runs of the other
builds take less than such a build. ``top_control_slots16_part1`` took 237 s,
``top_perf_nocache`` 143 s, ``top_review_long_row_hub_slots16`` 73 s and
``top_counters_at_completion_nocache`` 63 s. Moving a parameter set to
Verilator would therefore cost about as much as it saves, and those runs
stay on the simulator.

Coverage
========

Every Verilator build of ``make test`` counts line, branch and cover point
hits (``--coverage-line --coverage-user``), and every Verilator run writes
``coverage.dat`` into its run folder. ``make coverage`` takes these files from
the unit and top-level runs, merges them with ``verilator_coverage`` into
``build/coverage/coverage.dat``, writes annotated sources to
``build/coverage/annotated`` and prints the figures of every file of ``rtl/``
and their total, followed by the hit count of every cover point. The report
fails when a Verilator run has left no data, when a line of the data cannot
be parsed and when an exclusion matches no point. ``make coverage-target``
reads the merged data again and fails, naming each miss, when line or branch
coverage of ``rtl/`` is below 90% or a cover point has no hit. In ``make ci``
the two are separate steps, so a missed target is reported apart from
missing data.

A line is a source line of a statement block that Verilator instruments. It
is hit when a block holding it has run in any instance and any build. A
branch is one arm of an ``if`` or of a conditional operator. Case items
count as lines. Only code that some Verilator build elaborates is counted,
so the generate branches of parameter sets that run on the simulator alone
(no cache, 16 and 128 slots, one feature port, 32 and 256 reads outstanding)
appear only where a unit test builds them.

Each Verilator build makes public to the VPI only the signals and parameters
of its toplevel and the few internal signals that tests read, which are named
in ``dv/cocotb_public.vlt``. With the whole design public, most of the logic
became one very large function that took most of an hour to compile. Without
it, Verilator folds the package's functions into their callers, so
``abx_pkg.sv`` has no lines or branches of its own in the figures.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists every exclusion as a file pattern, a
selector and a reason. The selector takes the whole file (``file``), every
line that reads a given text (``line TEXT``) or a block from the line that
reads a given text to the next ``end`` keyword or ``endif`` at its
indentation (``block TEXT``). Only code that never runs in a simulation of
the shipped design is excluded, each entry with its reason: the simulation
models of the memory macros, constant functions that only elaboration
evaluates, code that exists only for the assertions, and default arms of
case statements whose selector cannot take any other value.

Cover points
------------

The cover points of the test plan are written as cover properties and
covergroups in testbench files (``dv/tb/abx_cover_*.sv``) that are bound into
the units, so they run in every top-level simulation and are counted in the
Verilator runs. Verilator's ``get_coverage()`` returns 0, so the hits are
read from the coverage data, where a property is named by its module and
label and a bin by its covergroup, coverpoint and bin.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Condition
   * - ``abx_cover_walker.slot_pool_full``
     - every destination slot is in use
   * - ``abx_cover_walker.degree_zero_run``
     - the walker hands out a run of degree-0 nodes
   * - ``abx_cover_walker.hub_split``
     - a node leaves as its first segment, with more to follow
   * - ``abx_cover_walker.abort_mid_hub``
     - an abort reaches the walker while it still owes segments of a hub
   * - ``abx_cover_reorder.reorder_full``
     - every reorder entry is allocated
   * - ``abx_cover_cache.mshr_target_list_full``
     - a miss finds its line's MSHR without target room and is sent on
       without allocating
   * - ``abx_cover_cache.non_allocating_miss``
     - any miss that reads memory without allocating
   * - ``abx_cover_writeback.burst_cut_at_4kb``
     - the next line of a run starts a new 4 KB page, so the burst ends
   * - ``cg_job.cp_op``, ``cg_job.cp_in_fmt``, ``cg_job.cp_out_fmt``,
       ``cg_job.x_op_in_fmt``
     - every operation (SAMPLE included), feature format and output
       format, and every operation on every feature format, over
       dispatched jobs that pass the descriptor check
   * - ``cg_error.cp_err``
     - every error class (descriptor fetch and check, row-pointer read and
       order, index and weight read, index range, feature read, output
       write, abort) in a completion record

The bin ``sample`` of ``cg_job.cp_op`` and its three crosses with the
feature formats were added after the first coverage run of release 1.1.
The clean ``.ci/run`` of release 1.1's final RTL and tests counts all 86
points and bins hit, these four included.

Test plan
=========

Status is written (test exists) or not yet written. A cover point is the
condition that the stimulus of the test is built to reach.

Main path
---------

.. list-table::
   :header-rows: 1
   :widths: 30 25 30 15

   * - Feature or corner case
     - Test
     - Cover point
     - Status
   * - register reset values
     - ``test_registers_after_reset``
     - ID, VERSION, CTRL, SPLIT, STATUS.idle
     - written
   * - degree 0, degree 1, empty job
     - ``test_degree_zero_and_one``
     - all-zero-degree job, node_count 0
     - written
   * - long degree-0 runs, 10,000 nodes
     - ``test_long_degree_zero_run``
     - 10,000 consecutive degree-0 nodes
     - written
   * - rows of 1, 7, 8, 9, 16, 33, 64, 65, 1,024 elements
     - ``test_row_lengths``
     - every row slot, P = 8, 4, 1
     - written
   * - rows straddling a line and the table's end
     - ``test_rows_straddle_lines_and_table_end``
     - last row ending exactly at the table's end
     - written
   * - one neighbor repeated within a row and across edges
     - ``test_repeated_neighbor``
     - 12 consecutive edges on one line
     - written
   * - one line named again while its fill is in flight
     - ``test_repeated_line_in_flight``
       (``make test-top_review_repeated_in_flight``)
     - cold cache, fills answered 600 cycles after their read, a line named
       8 and 11 times in one node and across two nodes. Every count of
       CACHE_LOOKUP, HIT, MISS, MERGE and BYPASS and the reads per line
       must follow the fetch rules of the specification (Concurrent
       requests): one miss, up to seven merges, then reads around the cache
     - written
   * - random graphs on fixed seeds
     - ``test_random_graphs``
     - short and long rows, 60 nodes
     - written
   * - R-MAT power-law graph
     - ``test_rmat_graph``
     - hubs and long degree-0 runs of a 512-node R-MAT graph
     - written
   * - mixed degrees 1 to 9, short rows, bit-exact
     - ``test_mixed_short_rows``
     - lane-group sharing between nodes
     - written
   * - random mixes of short rows
     - ``test_short_row_mixes`` (``make test-top_short_rows``, and at 16
       slots ``make test-top_short_rows_slots16``)
     - every row length from 1 to 32 once, every format and op pair, degrees
       0 to 40 with hubs of 65 to 400 edges split at SPLIT 64, bypassed and
       cached jobs on two rings
     - written
   * - node_first above 0
     - ``test_node_first_offset``
     - output at out_base + n * out_stride
     - written
   * - random initial state
     - ``test_random_start`` (``make test-top_main`` and
       ``make test-top_random_start``)
     - reset from random flop contents
     - written. The Verilator run of ``top_main`` starts every flop at a
       random value, and ``top_random_start`` runs the test on the simulator
       with the top's flops and memories started from random two-state
       values
   * - output port held off under rows of 1,024 elements
     - ``test_output_stall_fills_reorder`` (module ``test_abx_backpressure``,
       registered in ``dv/tests_backpressure.mk``)
     - every reorder entry allocated, results equal to the model
     - written

Rings, completion and reset
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 25 30 15

   * - Feature or corner case
     - Test
     - Cover point
     - Status
   * - priority and rotation over four rings
     - ``test_four_rings_static_priority``
     - dispatch order equal to the model's
     - written
   * - doorbells in mid-traffic on all rings
     - ``test_doorbells_in_mid_traffic``
     - four waves of doorbells with jobs in flight
     - written
   * - completion ring wrap and full
     - ``test_completion_ring_wrap_and_full``
     - CPL_PROD held three ahead of CPL_CONS, wrap of a 4-slot ring
     - written
   * - interrupt
     - ``test_interrupt``
     - done set and masked, W1C clear
     - written
   * - reset in mid-traffic, access in the first cycle after reset
     - ``test_reset_in_mid_traffic``, ``test_reset_when_idle_then_first_cycle_write``
     - jobs on all four rings at reset, read and write at edge 1
     - written
   * - priority among rings whose next descriptor has arrived
     - ``test_present_descriptor_of_higher_priority_wins``
       (``make test-top_dispatch``)
     - a full 4-slot completion ring released one slot at a time, descriptor
       reads delayed at random, the highest-priority ring's up to 1,500
       cycles; a descriptor counts as present once its last beat has been
       accepted before the release write starts
     - written
   * - degree-0 jobs on two rings
     - ``test_degree_zero_rings``
     - zero runs interleaved between rings
     - written
   * - STATUS.idle over outstanding slot reads
     - ``test_idle_waits_for_slot_reads_after_disable``,
       ``test_idle_waits_for_slot_reads_after_abort``
       (``make test-top_ring_rules``)
     - slot reads answered 400 cycles late, ring disabled or aborted with
       all three outstanding, idle polled until the last beat
     - written
   * - fence and invalidate of an INVALID descriptor
     - ``test_invalid_descriptor_ignores_fence``,
       ``test_invalid_descriptor_ignores_invalidate``
     - INVALID fenced job behind a long job against a lower-priority ring,
       hits of a cached job after an INVALID invalidate, and a valid
       invalidate as control
     - written
   * - ring setup registers of an enabled ring
     - ``test_ring_registers_held_while_enabled``
     - RING_BASE_LO, RING_BASE_HI and RING_SIZE written while enabled, read
       back and a job posted from the old ring
     - written

Operations and formats
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 25 30 15

   * - Feature or corner case
     - Test
     - Cover point
     - Status
   * - every op on FP32 features, FP32 and BF16 output, ReLU
     - ``test_fp32_ops``
     - NaN, infinity, signed zero and subnormal inputs
     - written
   * - every op on BF16 features
     - ``test_bf16_ops``
     - BF16 output rounding, canonical NaN
     - written
   * - INT8 ops, INT32 output, scale, weight fixed point
     - ``test_int8_ops`` (module ``test_abx_int8``, run ``top_int8``)
     - wfrac 6, every allowed output format
     - written
   * - canonical NaN on degree-1 and degree-2 nodes
     - ``test_nan_and_signed_zero_short_nodes``
     - BF16 0xFFC0 and FP32 0x7F800001 passing alone
     - written
   * - split hubs give the bits of an unsplit run
     - ``test_split_hub_same_bits``
     - SPLIT 64, a 1,500-edge hub
     - written
   * - a hub of 100,000 edges at 16 slots
     - ``test_hub_100k_split_same_bits`` and ``test_abort_hub_100k_segments``
       (8-element rows, threshold 64)
     - segments over 16 slots, split against unsplit bits, abort in flight
     - written
   * - a hub of 1,024-element rows in more segments than slots
     - ``test_long_row_hub_more_segments_than_slots``
       (``make test-top_review_long_row_hub_slots16``)
     - 1,100 edges of BF16 rows in 18 segments at 16 slots, rows against
       the model. A 100,000-edge hub on such rows would take 1.6 million
       cycles in the tree and is not run
     - written
   * - build parameters at their ends (slots 16 and 128, cache none, 32 KB and
       128 KB, outstanding 32 and 256, one port)
     - ``test_abx_main`` as top_main_slots16, top_main_slots128,
       top_main_nocache, top_main_cache32, top_main (128 KB), top_main_out32,
       top_main_out256 and top_main_one_port
     - each end
     - written (the simulator only; Verilator runs the default build)
   * - port-1 enable toggled in traffic
     - ``test_port1_toggle_bypassed``, ``test_port1_toggle_cached``
     - drain point both ways, bypassed and cached jobs
     - written
   * - port-1 enable changed with the giving port stalled
     - ``test_port1_change_with_reads_held`` (``make test-top_port1_held``)
     - ARREADY of the giving port held low from before the CTRL write to
       well after it, with cache fills and non-allocating reads waiting, three
       rounds each way; STATUS must not change during the hold, and port 1
       completes at most 14 AR transfers from the write's BVALID until
       STATUS.port1_active reads 0
     - written, at most 12 transfers seen
   * - cached jobs with heavy reuse
     - ``test_cached_jobs``
     - hits, misses and merges on a 40-row table, CACHE_LOOKUP equal to
       the line requests, beats equal to misses plus bypass reads
     - written
   * - every descriptor field drawn over its legal range, mixed on four
       rings
     - ``test_random_mix`` (``dv/tests_random.mk``), 2 batches of 6 jobs per
       run: ``top_random_mix`` (seed 1) and ``top_random_mix_seed2`` on both
       simulators, and on the simulator ``top_random_mix_slots16`` (seed 16),
       ``_slots128`` (128), ``_out32`` (32), ``_out256`` (256),
       ``_one_port`` (3), ``_nocache`` (4) and ``_cache32`` (5), and on
       Verilator ``top_random_mix_four`` (seed 1 as one batch of 4 jobs,
       whose third is a mean over 767-element rows with runs of degree-0
       nodes). Each of these must post three valid SAMPLE jobs with picks,
       of both modes and two fanouts, and ``top_random_mix_four`` two (see
       Random job mixes). ``top_random_mix_start1006`` and ``_start1007``
       run one batch of two jobs on Verilator from the start seeds 1006 and
       1007, which failed at time 0 while the reset had no edge of its own
       (see Soak runs). ``top_random_mix_abort_mean`` replays part of soak
       seed 3015 on Verilator (see Known Issues). These three soak cases
       require no SAMPLE job
     - the drawn values tallied on ``drawn`` lines (see Random job mixes)
     - written
   * - cache invalidate, fence, fill errors
     - ``test_fence_orders_behind_ring_writes``,
       ``test_invalidate_sees_bypass_writes``, ``test_fill_error_not_installed``
     - SLVERR on a fill, invalidate behind a bypass job's writes
     - written
   * - register invalidate with cache jobs queued on three rings
     - ``test_invalidate_with_cache_jobs_queued``
       (``make test-top_review_invalidate_queued``)
     - RING_HEAD still while CTRL.invalidate reads 1, every line of the jobs
       dispatched after the clear read again after the earlier jobs' records
     - written
   * - R-MAT through a cold cache
     - ``test_rmat_cold_cache`` (``make test-top_review_rmat_cold``)
     - 128-element BF16 rows over a 256 KB table at a 150-cycle fixed
       latency, beats and line requests per cycle printed on a ``MEASURE``
       line, reads around the cache required
     - written, 0.66 beats and 2.02 line requests per cycle

Errors and abort
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 25 30 15

   * - Feature or corner case
     - Test
     - Cover point
     - Status
   * - index out of range
     - ``test_index_out_of_range``
     - failing node in mid-job, other ring clean, ERR_INFO
     - written
   * - feature table past 2^48, and unused formats
     - ``test_feat_fit_past_top``, ``test_unused_format_checks``
       (``make test-top_desc_rules``)
     - tables ending past and exactly at 2^48, in_fmt or out_fmt 3 with the
       checks that they skip, each record against the model
     - written
   * - EXOKAY write responses
     - ``test_row_write_exokay``, ``test_record_write_exokay``
     - first row burst and a completion record answered EXOKAY
     - written
   * - AXI attributes
     - ``test_axi_attributes``
     - every AR and AW field of a bypassed and a cached job against the
       Ports tables
     - written
   * - feature table ending at 2^48
     - ``test_table_end_at_top_bypassed``, ``test_table_end_at_top_cached``
       (``make test-top_table_end``, ``make test-top_table_end_nocache``)
     - rows 7 and 6 of an 8-row table whose last line ends at 2^48
     - written
   * - SLVERR on a gather
     - ``test_feature_slverr``
     - second line of a 64-element row
     - written
   * - index, weight and row-pointer read errors
     - ``test_stream_read_errors``
     - one faulty line in each stream
     - written
   * - decreasing and out-of-range row pointers
     - ``test_rowptr_checks``
     - both ERR_ROWPTR_BAD conditions
     - written
   * - descriptor check
     - ``test_invalid_descriptors``
     - five single-bit masks and one multi-bit mask
     - written
   * - descriptor fetch error
     - ``test_descriptor_fetch_error``
     - IRQ_STATUS.fetch_err
     - written
   * - SLVERR on an output write
     - ``test_write_error``
     - no burst of the job starts in any cycle after the one in which the
       error response is accepted
     - written
   * - abort
     - ``test_abort``
     - no burst later than 64 cycles after the abort, prefix of rows
     - written
   * - abort in the middle of a mean node of several chunks
     - ``mean_after_int8_mean_abort`` (``make test-unit_norm``)
     - INT8 mean rows of 127 elements with four partials, the abort at 16
       times over the job, an FP32 mean job with BF16 output after it
     - written
   * - abort inside a hub of more segments than slots, at 64 slots
     - ``test_abort_hub_past_slot_count`` (``make test-top_review_abort_hub``)
     - a 6,000-edge hub split at 64, the abort once 1,091 edges are handed
       on and before the hub ends, status ABORTED required, a job posted on
       another ring after the abort
     - written
   * - abort while a hub's segments are in flight
     - ``test_abort_split_hub``
     - SPLIT 64, hubs of 3,000 and 2,500 edges
     - written
   * - abort with the job's row-pointer or index lines still in flight
     - ``test_abort_with_pointer_lines_held``,
       ``test_abort_with_prefetched_index_lines_held``,
       ``test_abort_with_stream_opened_early`` (``make test-top_abort_reads``)
     - held lines answered 400 cycles after their read, the abort while the
       first is in flight, every read returned before the record, at most 6 index or weight reads per stream
       and 10 per job issued after the abort
     - written
   * - range opened for a job that then fails at ``node_first``
     - ``test_first_pointer_at_line_end`` (``make test-top_abort_reads``)
     - ``rowptr[node_first]`` ending a line, the next pointer below it
     - written
   * - failing node whose first rows are ready ahead of its error
     - ``test_failing_node_writes_no_partial_row``
       (``make test-top_review_partial_row``)
     - failing edge last in its node, rows 2 KB into a 4 KB page
     - written
   * - next job's index stream behind a hub that fills the index buffer
     - ``test_next_job_waits_for_hub_index_stream``
       (``make test-top_review_next_stream``)
     - cached 64-row table, fixed index latency
     - written
   * - completion record write error and CPL_ERR
     - ``test_completion_write_error``, ``test_completion_write_error_twice``
     - SLVERR on a record, one and two slots
     - written

Counters and performance
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 25 30 15

   * - Feature or corner case
     - Test
     - Cover point
     - Status
   * - exact counters and the specification's identities
     - ``test_counters``
     - EDGES, ROWS, PF_N, feature beats and bypass reads equal to the model,
       m = md + mf and the other identities, counter clear
     - written
   * - counters read from the cycle in which the last record is answered, bypassed jobs
     - ``test_completion_counts_bypassed``
     - sum and weighted sum on short and long rows (8, 16, 33 and 100 elements) and a
       300-edge hub, one job per counter window, every exact count and identity
     - written
   * - the same for cached jobs
     - ``test_completion_counts_cached``
     - sum, weighted sum and mean on tables of 12 to 40 rows, so that lookups hit, miss
       and merge
     - written
   * - the same for jobs in flight together
     - ``test_completion_counts_back_to_back``
     - six jobs on two rings, cached and bypassed, including a job with node_count 0,
       counters read at the last record
     - written
   * - a counter clear written at a job's record
     - ``test_completion_counts_clear_at_record``
     - the clear starts in the cycle in which the record is answered, every counter reads 0
       after it, and the next job's counts are its own alone
     - written
   * - counters of an aborted job
     - ``test_completion_counts_abort``
     - abort 1,200 cycles into a cached weighted sum, only the identities that hold for
       every status, then a job of another ring in a new counter window
     - written
   * - use case 1: at least 1.8 feature read beats per cycle
     - ``test_throughput_use_case_1`` (FP32 rows of 64 elements, the four
       lines per edge of 128 BF16 elements), ``test_use_case_1_bf16_bypass``
       and ``test_use_case_1_bf16_cached`` (BF16 rows of 128 elements,
       bypass and cold cache)
     - 20,000-cycle window at a 150-cycle fixed latency. The BF16 tests
       check every output row against the model bit for bit and against
       SciPy float64 sums within the bound of the Independent checks.
     - written, 2.000 (``make test-top_perf``), 2.000
       (``make test-top_usecase_1_bypass``) and 1.998
       (``make test-top_usecase_1_cached``)
   * - use case 2: 3.5 edges per cycle on cached max pooling
     - ``test_use_case_2_max_pooling``
     - hot set in the cache, 16-element BF16 rows, results against the model
       and ``maximum.reduceat``, on the 128 KB and the 32 KB cache builds
     - written, 3.91 (``make test-top_usecase_2``) and 3.91
       (``make test-top_usecase_2_cache32``)
   * - max pooling at average degree 8 and at degree 5
     - ``test_max_pooling_low_degrees`` (``make test-top_max_pooling_low_degrees``)
     - use case 2's table and cache, 6,000-cycle windows, edges per cycle
       printed on ``MEASURE`` lines and not held to a target, results against
       ``maximum.reduceat``
     - written, 3.70 and 3.79
   * - use case 3: tree busy 85% on R-MAT with one port
     - ``test_use_case_3_rmat_one_port``
     - port 1 disabled, bypassed jobs, a hub split and unsplit with the same
       bits
     - written, 94.8% (``make test-top_usecase_3``)
   * - use case 3 with cached jobs
     - ``test_use_case_3_rmat_cached``
     - port 1 disabled, cached sum jobs of 80 nodes drawn at random from one
       R-MAT graph of 16,384 nodes and 262,144 edges, rows and CACHE_LOOKUP
       against the model
     - written, 62.8%, target missed (``make test-top_usecase_3_cached``)
   * - use case 2 at degree 5 and at Poisson degree 8
     - ``test_max_pooling_degree_5``, ``test_max_pooling_degree_8``
     - 64 KB table read into the cache by a job that reads every row once,
       jobs of 300 nodes, 3.5 edges per cycle required, results against the
       model and ``maximum.reduceat``
     - written, 3.31, target missed (``make test-top_usecase_2_degree_5``),
       and 3.63 (``make test-top_usecase_2_degree_8``)
   * - use case 4: GCN-normalized weighted sum, INT8 features, FP32 weights
     - ``test_use_case_4_gcn_int8``
     - R-MAT graphs made undirected with a self loop on every node,
       weights ``1 / sqrt(d_i d_j)`` in FP32 from the degrees with the loops,
       symmetric per-tensor INT8 features of 1,024, 100 and 24 elements at
       wfrac 14, 15 (weight 1 saturates) and 12, INT32, FP32 and BF16
       outputs, bypassed and cached. Rows and records against the model bit
       for bit, INT32 rows equal to NumPy INT32 sums with the weights
       rounded by NumPy, FP32 and BF16 rows within 1 ulp of the float64
       value, and the fixed-point sum within ``2^-wfrac * sum |x|`` of the
       SciPy sum with the FP32 weights.
     - written, worst 0.500 ulp (``make test-top_usecase_4``)
   * - use case 6: index demand stalls under 1%
     - ``test_use_case_6_counters``
     - sequential streams, back-to-back jobs, exact counters against the model
     - written, 0.78% (``make test-top_usecase_6``)

Counters that depend on timing (ACTIVE, TREE_BUSY, INDEX_STALL, the cache
classification and the prefetch accounting other than N) are checked only
through the identities of the specification (section Counters).

The ``test_completion_counts`` tests are in ``test_abx_counters_at_completion``
(``make test-top_counters_at_completion``, and
``make test-top_counters_at_completion_nocache`` for the cache-less build). They
start their counter reads in the cycle in which the testbench sees the B
handshake of the last record, because a job is in flight until then and the
identities hold from that cycle on. The low words are read one after another
over about 120 cycles, so each snapshot starts one counter further along a
fixed order, which puts the counters counted nearest the end of a job (ROWS,
EDGES, PF_N, PF_DELTA, PF_D, PF_B, CACHE_BYPASS and the feature beats) first
in one snapshot each. The counters are read again once the block is idle and checked the
same way. PF_A + PF_B is compared with the index and weight line reads seen on
the descriptor port, which the tests tell apart by placing every array on lines
of its own. FEAT_BEATS0 and FEAT_BEATS1 are compared with the R beats
seen on each feature port.

Neighbor sampling
-----------------

The top-level sampling tests predict every job with the model and, apart
from it, with the sampler of the tests on randomgen's ThreeFry, and require
the two to agree on records, rows, picks and pick counts. Every test checks
records and rows against the model and the rows of completed jobs against
NumPy and SciPy on the sampled adjacency. All but the reset test also check
the descriptor-port reads: on clean batches every ring slot and pointer line
once, every pick line at least once and no other line, and with failing
jobs only lines that some job needs.

.. list-table::
   :header-rows: 1
   :widths: 30 25 30 15

   * - Feature or corner case
     - Test
     - Cover point
     - Status
   * - S1: GraphSAGE mean, fanout 10 without replacement
     - ``test_s1_graphsage_mean`` (``make test-top_sampling_s1``)
     - R-MAT graphs of 512 nodes at average degree 16, 128-element BF16
       rows, FP32 output, both ports, bypass, 150-cycle fixed latency, two
       jobs posted ahead, feature read beats over a 20,000-cycle window,
       rows within the float64 bound of SciPy
     - written, 1.8955 beats and 0.4776 picks per cycle, worst row 0.36 of
       the bound
   * - S2: max pooling, fanout 20 with replacement
     - ``test_s2_max_pooling_replace`` (``make test-top_sampling_s2``)
     - use case 2's table of 16-element BF16 rows in the cache, 300-node
       graphs at degree 16, EDGES per cycle over a 20,000-cycle window,
       rows against ``maximum.reduceat`` on the sampled lists bit for bit
     - written, 1.97 edges and 1.98 picks per cycle
   * - S3: hubs only, fanout 25
     - ``test_s3_hub_picks`` (``make test-top_sampling_s3``)
     - 160 nodes of degree 10,000 to 12,000, picks per cycle over 5,000
       cycles against 85% of 64 reads over the mean descriptor-port round
       trip measured in the same window
     - written, 0.4112 picks per cycle at a 153.0-cycle round trip, bound
       0.4183, target 0.3556
   * - S4: SAMPLE jobs
     - ``test_sample_rows``, ``test_sample_positions``,
       ``test_sample_then_aggregate``, ``test_sample_empty_jobs`` and the
       rest of ``test_abx_sample_jobs``
       (``make test-top_sample_jobs``, ``make test-top_sample_jobs_long``,
       ``make test-top_sample_jobs_empty``)
     - rows, records and counters against the model and the test's sampler
       at fanouts 1, 10 and 64 in both modes, distinct positions without
       replacement, and an aggregation over the listed neighbors.
       Uniformity is checked on the sampler's testbench
     - written
   * - S5: errors of sampled jobs
     - ``test_s5_sampled_errors`` (``make test-top_sampling_part1``)
     - an out-of-range pick, two out of position order, SLVERR on the index
       lines and on the weight lines of two picks and on a feature line that
       a pick reads, beside jobs on ring 1, with the error registers checked.
       Then an abort of a job of 4,000-edge hubs at fanout 64 while ring 1
       runs: ABORTED with node and edge 0, rows a prefix of the model's, no
       burst more than 64 cycles after the abort, nothing outstanding
     - written
   * - S6: determinism
     - ``test_s6_determinism`` (``make test-top_sampling_part5`` and the
       runs ``top_sampling_s6_*`` at every build parameter end)
     - one job at fanout 7 and one at fanout 20 with replacement, each
       bypassed and cached, beside unsampled and sampled traffic on three
       other rings. The digests of their rows must equal the model's, which
       does not depend on the build, and agree with the cache on and off
     - written
   * - a sampled job for the netlist
     - ``test_sampled_short_job`` (``make test-top_sampling_part5`` and
       ``make netlist`` on both builds)
     - six nodes of degrees 7, 2, 0, 4, 11 and 3 at fanout 4 on 8-element
       FP32 rows, bypassed, against the model and the independent sampler,
       with descriptor, feature and burst reads checked. It takes 508 cycles
       on the RTL, 466 of them from the doorbell
     - written
   * - weighted sampled sums
     - ``test_weighted_sampled`` (``make test-top_sampling_part4``, and
       ``make test-top_sampling_weighted_nocache`` on the cache-less build)
     - weighted sum, sum and mean on FP32 and INT8 features, bypassed and
       cached, fanouts 3, 8 and 17, a third with replacement, hubs of 120
       edges
     - written
   * - sampled and unsampled jobs back to back (DS-1)
     - ``test_ds1_back_to_back`` (``make test-top_sampling_part4``)
     - seven sampled jobs in a row among 18 jobs on one ring, one of them
       op 5 (INVALID), feature reads checked
     - written
   * - descriptor pairs at the ring's limits (DS-3)
     - ``test_ds3_ring_pairs`` (``make test-top_sampling_part2``)
     - a half-posted pair on the highest ring, a pair across the wrap, fetch
       errors on either and both lines, a pair in a two-entry ring and its
       extension posted later, RING_HEAD read after each
     - written
   * - failing picks out of position order (DS-4)
     - ``test_ds4_failing_picks_out_of_order``
       (``make test-top_sampling_part2``)
     - the record names the first failing pick in pick order, not the
       lowest failing edge
     - written
   * - pick counters (DS-5)
     - ``test_ds5_counters`` (``make test-top_sampling_part3``)
     - bypassed, weighted and cached batches with Floyd replacements, exact
       counts against the model and identities against the pick-line reads
       seen
     - written
   * - reset under sampled traffic
     - ``test_reset_under_sampling`` (``make test-top_sampling_part3``)
     - reset with eight sampled jobs of hubs in flight on four rings and
       reads outstanding, a read of ID in the first cycle after the release,
       reset values and RING_HEAD 0, then three of the jobs again against
       the model
     - written
   * - rate limits of sampling
     - ``test_sampled_aggregation_limits`` and ``test_sample_job_limits``
       (``make test-top_sampling_limits``)
     - sampled sums and means at fanout 10 below and just above the degree,
       the same sums and means unsampled, a weighted sum, and SAMPLE jobs at
       fanouts 1, 10 and 64 and of degree-0 nodes, picks passed on per cycle
       held to two (one for the weighted sum)
     - written, figures below

``test_abx_sampling_limits`` measures one case after another on one
bring-up per test. Each case keeps three jobs posted ahead on ring 0 at a
fixed 150-cycle latency with no pauses, and reads EDGES, ROWS, PICKS and
PICK_REPLACE at the start and end of a 2,000-cycle window that opens once
the case's first job has completed. EDGES counts the picks passed on to
gather issue. The aggregation cases read one table of 1,024 16-element BF16
rows through the cache, which an unsampled job reads in full first, and
their jobs are checked as those of S1 are. The SAMPLE cases are checked as
in ``test_sample_rows``, with the pick counters, EDGES and ROWS compared at
the end of the test. Each case also prints the picks per cycle that one
generator block per cycle would allow over its jobs, counting
ceil(d'/2) blocks for a node, one for a run of degree-0 nodes and one for a
job end. The run took 60 s of processor time on Verilator, and a single run
on the simulator gave the same figures.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Case (``make test-top_sampling_limits``)
     - Picks per cycle
     - Rows per cycle
     - One block per cycle
   * - sampled mean, fanout 10, Poisson degree 4, 200 nodes a job
     - 0.75
     - 0.17
     - 1.77
   * - sampled sum, fanout 10, Poisson degree 4, 200 nodes a job
     - 1.13
     - 0.30
     - 1.75
   * - unsampled sum, Poisson degree 4, 300 nodes a job (edges)
     - 2.83
     - 0.71
     -
   * - unsampled mean, Poisson degree 4, 240 nodes a job (edges)
     - 2.71
     - 0.68
     -
   * - sampled sum, fanout 10, degree 11 to 13 (1.06 Floyd replacements per
       cycle), 140 nodes a job
     - 1.99
     - 0.21
     - 2.00
   * - sampled weighted sum, fanout 10, Poisson degree 16, 70 nodes a job
     - 1.00
     - 0.09
     - 1.99
   * - SAMPLE, fanout 1, Poisson degree 16, 360 nodes a job
     - 0.47
     - 0.48
     - 1.00
   * - SAMPLE, fanout 10, Poisson degree 16, 140 nodes a job
     - 1.91
     - 0.19
     - 1.99
   * - SAMPLE, fanout 64, degree 65 to 80, 20 nodes a job
     - 1.87
     - 0.030
     - 2.00
   * - SAMPLE, fanout 10, degree 0, 540 nodes a job
     - 0
     - 0.99
     -
