=============================
Abbeyleix-GNN Architecture
=============================

The engine is split into an access side and an execute side. The command
processor, CSR walker, index streamer, neighbor sampler and gather issue walk
the graph and issue feature reads well ahead of use. The neighbor reorder,
unpack, reduction, normalization and writeback consume the returned lines
strictly in CSR order, which within a node of a sampled job is pick order.
The two sides meet in the reorder buffer, which every read reserves an entry
in before it is issued. Everything after the reorder buffer
is in order, so jobs, nodes and errors are resolved at in-order points and
the arithmetic is deterministic whatever the memory latency.

What the block does at its ports and registers is defined in the
Abbeyleix-GNN Interface Specification. This document describes how the
design does it.

Clock, reset and build
======================

The design has one clock, ``clk_i``, at 400 MHz on ASAP7 (2.5 ns at the slow
corner), and one active-low reset, ``rst_ni``, asserted asynchronously and
released through the two-flop synchronizer wrapper ``abx_rst_sync``. Every
unit receives the synchronized reset. Control state is reset, array contents
are not.

.. list-table::
   :header-rows: 1
   :widths: 28 12 20 40

   * - Parameter
     - Default
     - Tested ends
     - Sizes derived from it
   * - ``DEST_SLOTS``
     - 64
     - 16, 128
     - slot pool, slot table
   * - ``CACHE_KB``
     - 128
     - 0, 32, 128
     - cache sets per bank (0 removes the cache)
   * - ``FEAT_OUTSTANDING``
     - 192
     - 32, 256
     - IDs per feature port, reorder entries
   * - ``FEAT_PORTS``
     - 2
     - 1, 2
     - feature read managers, reorder entries

The reorder buffer has ``ROB_ENTRIES`` entries, the power of two at or above
``2 * FEAT_PORTS * FEAT_OUTSTANDING`` and at least 256 (1,024 by default).
Fixed sizes are four job contexts, four descriptor rings, 64 MSHRs (8 per
cache bank) of 8 targets each, 64 reads outstanding on the descriptor port,
64 index-buffer lines per stream and 64 accumulator words.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 5 24 43 28

   * - No.
     - Module
     - Job
     - Sustained rate
   * - 1
     - ``abx_cmd``
     - register port, descriptor rings, dispatch, job contexts, abort,
       completion publishing, error registers, interrupt
     - one dispatch per descriptor round trip
   * - 2
     - ``abx_csr_walker``
     - row pointers, row-pointer checks, destination slots, hub segments
     - one slot per cycle
   * - 3
     - ``abx_index_streamer``
     - tagged sequential prefetch of column indices and weights
     - four edges per cycle
   * - 4
     - ``abx_gather_issue``
     - row address, bounds check, line split, reorder allocation, port choice
     - four line requests per cycle
   * - 5
     - ``abx_feature_cache``
     - 8 banks, 8 ways, non-blocking, MSHR merging, invalidate
     - four lookups per cycle
   * - 6
     - ``abx_axi_rd_mgr``
     - AXI read manager (three instances), ID allocation and return routing
     - one AR and one R beat per cycle per port
   * - 7
     - ``abx_neighbor_reorder``
     - reorder buffer, slot table, in-order retire
     - 8 entries and 128 useful bytes per cycle
   * - 8
     - ``abx_unpack``
     - byte alignment, format conversion, lane groups
     - one 64-lane group per cycle
   * - 9
     - ``abx_reduce``
     - weight multiply, pairing tree, segmented comparator scan, partial
       accumulators, node result queue
     - one 64-lane group per cycle
   * - 10
     - ``abx_norm_pack``
     - partial combine, mean, INT8 scale, ReLU, output conversion
     - 32 lanes combined and one 64-byte output piece per cycle
   * - 11
     - ``abx_writeback``
     - write combining, output write manager, completion records, counters,
       rows of SAMPLE jobs
     - one 64-byte beat per cycle
   * - 12
     - ``abx_sampler``
     - picks of sampled jobs, pick-line lookup, edge beats of picks
     - two picks per cycle, one in weighted sums

Shared types and enums (descriptor, job context, slot item, edge beat,
reorder entry, lane group, node result, output piece, op, formats, status,
error codes, counter indices, register offsets) come from ``abx_pkg``. Every
unit stream is valid/ready except the AXI R channels and the returns written
into the reorder buffer, which are always accepted.

Channels
========

.. list-table::
   :header-rows: 1
   :widths: 24 26 20 30

   * - Channel
     - From, to
     - Payload
     - Flow control
   * - ``job_ctx``, ``job_abort``
     - command processor, all units
     - ``job_ctx_t`` (613 bits) per tag
     - level, stable while the tag is in use
   * - ``job_start``
     - command processor, walker
     - job tag
     - valid/ready
   * - ``desc_req`` (5 clients)
     - command processor, walker, streamer (index, weight), sampler,
       descriptor port
     - ``desc_req_t``, one line
     - valid/ready per client
   * - ``desc_rsp``
     - descriptor port, clients
     - ``desc_rsp_t``, one 256-bit beat
     - valid only, space reserved before the request
   * - ``so``
     - walker, streamer
     - ``stream_open_t``, a job's edge range
     - valid/ready, once per job, in job order
   * - ``item``
     - walker, streamer
     - ``slot_item_t``, node, segment, degree-0 run or job end of unsampled
       jobs, and every job end
     - valid/ready
   * - ``smp_item``
     - walker, sampler
     - ``slot_item_t``, node, degree-0 run or job end of sampled jobs, and
       every job end
     - valid/ready
   * - ``src``
     - walker, gather issue
     - ``job_src_t``, the tag and whether the job is sampled
     - valid/ready, once per job at its start, in job order
   * - ``slot_info``
     - walker, reorder
     - ``slot_info_t`` for one slot
     - valid only, two cycles after the slot is handed out
   * - ``slot_free`` (8)
     - reorder, walker
     - slots whose last entry retired
     - valid only
   * - ``edge``
     - streamer, gather issue
     - ``edge_beat_t``, up to 4 consecutive edges of one job in at most 2 slots
     - valid/ready
   * - ``smp``
     - sampler, gather issue
     - ``edge_beat_t``, up to 2 picks of one node, each with its edge number
     - valid/ready
   * - ``list``
     - gather issue, writeback
     - ``list_rec_t``, the picks of one SAMPLE beat, a degree-0 run or a job end
     - valid/ready, one record at every job end, in job order
   * - ``alloc`` (4)
     - gather issue, reorder
     - ``rob_meta_t`` (142 bits) per entry
     - valid only, gated by gather's free count
   * - ``retired_count``
     - reorder, gather issue
     - entries retired this cycle
     - every cycle
   * - ``bypass_req`` (2)
     - gather issue, feature port p
     - ``feat_req_t``, line and reorder entry
     - valid/ready
   * - ``cache_req`` (4)
     - gather issue, cache
     - ``line_req_t``
     - valid/ready per lane
   * - ``fill_req``, ``fill_rsp`` (2)
     - cache, feature port p
     - ``feat_req_t``, ``feat_rsp_t``
     - valid/ready, valid only
   * - ``port_wr`` (2)
     - feature port p, reorder
     - ``rob_write_t``, entry and line
     - valid only
   * - ``cache_wr`` (8)
     - cache bank b, reorder
     - ``rob_write_t``
     - valid/ready, per-bank queue
   * - ``retire`` (8)
     - reorder, unpack
     - ``retire_t`` (765 bits) per entry
     - 8 valids, one ready for the beat
   * - ``grp``
     - unpack, reduction
     - ``lane_group_t`` (3,774 bits)
     - valid/ready
   * - ``node`` (4)
     - reduction, normalization
     - ``node_result_t`` per lane
     - valid/ready per lane, both from lane 0 up
   * - ``pool_rd``, ``pool_release``
     - normalization, reduction
     - word address, 2,048-bit word
     - one-cycle read, in-order release
   * - ``out``
     - normalization, writeback
     - ``out_piece_t``, up to 64 bytes of a row, whole rows of one line,
       or job end
     - valid/ready
   * - ``cpl_done``
     - writeback, command processor
     - ``cpl_done_t``, record response
     - valid only
   * - ``events``
     - every unit, writeback
     - ``events_t`` strobes, ORed
     - every cycle
   * - ``inval_req``, ``inval_done``
     - command processor, cache
     - invalidate request, clear done
     - one-cycle strobes
   * - ``port1_enable``, ``port1_active``, ``feat_idle``
     - command processor, gather issue, ports
     - port-1 request, setting in force, port idle
     - level
   * - ``port1_drain``, ``cache_busy`` (2)
     - gather issue, cache
     - change pending, a cache read presented to port p
     - level

Access side
===========

Command processor
-----------------

The command processor owns the register file, the four rings and the four
job contexts. Selection is a priority pick with one rotation pointer per
priority level. The selected ring's descriptor is read with one descriptor
port request, checked in five cycles (the fit check forms its 32 by 16 bit
product from four 16 by 8 bit parts), and either dispatched, held in the ring's own descriptor buffer
for a fence, or turned into an INVALID or fetch-error job. Dispatch loads a
context (decoded fields, chunk count, row slot, rows per group, partial
count, element shifts) and starts the walker with the job tag. INVALID and
fetch-error jobs are started too and pass as a bare job end, so their records
fall into dispatch order with no special path.

An extended descriptor takes two ring slots, each read with its own
descriptor-port request, and read-ahead counts slots, so an extension takes
one of the four places. A ring whose head descriptor has ``ext`` set is
eligible only once both slots are posted and have arrived, except in a ring
of two entries, where the descriptor is dispatched alone as an INVALID job
with BAD_EXT_RING. The check then covers 16 bits, the extension's among them,
and dispatch loads ``sampled`` (``ext`` and ``sample`` set, the job valid),
``replace``, ``fanout`` and ``seed`` into the context and advances the head
by two. A slot at the head whose word 0 has bit 31 set and op 7 is taken for
the extension of a pair whose first read failed. The ring's selection then
advances the head past it without a job, a completion slot or a record, so
a pair whose first line failed gives one fetch-error record.

The command processor counts reserved completion slots, publishes records in
order from ``cpl_done``, keeps the per-slot failure flags needed by CPL_ERR,
and drives ``job_abort`` for a tag from the abort write until the tag is
freed. One descriptor is fetched at a time, so dispatch takes one descriptor
round trip plus about 16 cycles.

CSR walker
----------

The walker reads the line holding the job's final row pointer first, then
streams row-pointer lines from ``node_first`` upward into a window of 16
lines that runs ahead of use and across job boundaries. Its 256 pointers
cover most of a pointer round trip of about 170 cycles, so degree-1 nodes on
8-element FP32 rows that hit in the cache are walked at 0.81 per cycle
(``make test-top_node_rate``). Two readers take the jobs in the window in
order: the opener and the walk. A started job waits one cycle in a register,
and items leave through two queues of four entries, one for each item output,
whose room is known at the start of the cycle. As the start is accepted, the
walker copies the job's pointer fields from its context and forms the word
offsets, the carries out of the low six address bits and a carry-save step
for the final pointer, so that the first and final pointer lines are two
independent two-operand adds when the start is taken. The copy relies on the
command processor keeping a context unchanged from the start of its job to
its completion. The start register, these adds and the pointer requests sit
in ``abx_csr_walker_request``.

The opener (``abx_csr_walker_open``) reads a job's final and first pointers
as soon as their lines arrive and sends the job's edge range to the index
streamer. Because the window runs ahead, the next job's range usually leaves
while the current job is still being walked. A job that reads no pointers,
fails on either of those two lines or is aborted before they arrive opens an
empty range, so every job opens exactly one range, in job order. The opener
reads a window slot only after its own line has been requested, because
until then the slot can still hold an older line.

The walk takes a job only after its range has been sent, so it never frees a
line that the opener still needs. It checks every pointer against its
predecessor and the final pointer and stops the job at the first violation
with a job end carrying ERR_ROWPTR_BAD. The opener checks only that
``rowptr[node_first]`` was read without error and is not above the final
pointer. An empty range therefore means that the walk fails the job at
``node_first``, but a job can also open a non-empty range and then fail there,
for example when ``rowptr[node_first + 1]``, on the next line, is below
``rowptr[node_first]``. Index and weight reads of such a job can then be
issued.

Slots are taken in order from a pool of ``DEST_SLOTS``. A node of degree
above the split threshold takes one slot per segment, marked first and last.
A run of degree-0 nodes takes one slot. The job end also takes a slot, so
that it retires through the reorder buffer like everything else. A slot
returns to the pool when its last reorder entry retires (``slot_free``), and
node state after that point travels with the in-order stream, so a hub of any
length needs only one free slot to continue. At its first split a hub keeps
its end pointer and the start and bound of its next segment, so the segments
after the first are formed without reading the pointer window. Each job
splits its hubs by the threshold in force when its start was accepted, which
the walker keeps per job tag. The item and its slot table entry
(``slot_info``) pass one register stage after the slot is handed out, in
which d' is formed for sampled nodes. The entry leaves from flops two cycles
after its slot is handed out, which is no later than the item leaves its
queue. The pool, this stage, the two item queues and the job-source queue
sit in ``abx_csr_walker_items``.

Items of sampled jobs (``job_ctx.sampled``) leave on ``smp_item`` to the
sampler, and items of other jobs on ``item`` to the index streamer, in job
order. Nodes and degree-0 runs enter the queue of their job's side. A job
end enters both queues in the same cycle, so it needs room in both, and each
side takes it when it is ready. A job that failed its fetch or its check
counts as unsampled. While the sampler is stalled, the streamer's side can
run at most about four job ends ahead. Each queue has four entries, where
three would hold the full rate, because at a depth of three the count check
of the common queue module ``abx_fifo`` is a constant, which Verilator
rejects.

For a sampled node the walker forms ``d' = 0`` for d = 0, K with replacement
and ``min(d, K)`` without, in the register stage after the slot is handed
out. The item's degree, its segment length and the slot table entry carry
d', and ``graph_degree`` carries d, so slot facts, degree-0 runs and the mean
divisor are right from the start. A sampled job is walked with a split
threshold of 0 and bit 32 of its split bound set, which no pointer can
exceed, so a sampled node is never split. The opener sends a sampled job an
empty range on ``so`` (edges 0 to 0, not weighted) without waiting for its
pointers, and the walk still reads them. At each job start the walker
pushes the job's tag and its ``sampled`` bit into a four-entry job-source
queue that drains on ``src`` to gather issue, in job order. A start waits
while that queue is full.

The nodes and degree-0 runs of a SAMPLE job (``ctx.sampled`` with op
SAMPLE) take no slot and send no ``slot_info``, because gather issue turns
their beats into list records that go to writeback without a reorder entry.
They are walked, given d' and sent to the sampler as in any sampled job,
and can leave while every slot is held. The job end of a SAMPLE job takes a
slot as for every job.

The walker takes ``job_abort`` through a flop and acts on it one cycle after
it rises. On abort the walker stops reading pointers once a request it has
already shown is taken, and issues one closing job end that also ends an
open node.
The closing job end of a failed or aborted job waits until every pointer line
the job requested has returned, and a window slot is freed only after its line
has returned.

Index streamer
--------------

Each of the two streams (column indices and, for a weighted sum, weights)
keeps a window of up to 64 lines in its own line buffer. Lines are
allocated in stream order and released when the consumer leaves them.
Lookups compare against the lines of the window and the lines in flight
(the outstanding-request list), so a demand for a line already requested is
a fast miss. Tagged prefetch keeps the window full. A line brought by
prefetch carries tag 0, and its first demand use sets the tag and prefetches
the line at the run-ahead distance. A demand miss, the opening of a stream
and any rise of the distance prefetch every line up to the distance, one or
two lookups per cycle. The distance is the product of a smoothed round-trip
measurement and the consumption rate counted over cycles without a demand
stall, formed with shifts and one small multiply. Four lines are added as a
margin, and the result is clamped to 63 lines.

The next job's stream opens as soon as the walker sends its edge range, but
it allocates buffer lines only once the current job's last line of the same
stream has been requested, so the current job can never be starved of
buffer space. From then on it prefetches up to the distance, less one line,
so that with the range sent early the job boundary costs no round trip. The streamer reads a half line per cycle into a staging
register and hands out up to four consecutive edges of one job per beat,
with their FP32 weights as read.

When a node or segment ends inside a beat, the first edges of the next node
of the same job fill the free lanes, so that node boundaries cost no beat
positions. The lanes below ``split`` belong to ``slot`` from position
``pos``, and the lanes from ``split`` on belong to ``next_slot`` from
``next_pos``. A beat that holds one slot has ``split`` equal to its edge
count. A degree-0 run, a job end and an item that carries an error travel in
beats of their own. Only the walker's current item is visible to the beat
generator, so a beat holds at most two slots, and an item that finds the
generator empty leaves in the cycle it arrives without being joined to the
next one. A node or job end whose job's stream is not recorded yet is taken
into the generator and waits there, so that the item ready depends on flops
alone. A degree-0 run needs no record and does not wait. The generator finds
the record of its job by counting job ends, and checks a lap bit written with
the record rather than the tag, because the slot can still hold the record of
the job four places back, whose tag may have been reused. Every job end
therefore closes its own record, including that of an empty job whose end
arrives while all four records are busy. A sampled job takes part in this
count like an INVALID job. It opens an empty range, none of its items
reaches the streamer, and its job end, which the walker sends to both the
streamer and the sampler, closes the empty record, so the records and lap
bits of the following jobs stay in step.
The first beat of a job still ends at the first line end of its
streams. A stream read error cuts the beat in front of the failing edge,
which then leads a beat of its own that carries the error.

The two streams of a weighted sum need not share a line phase, because
col_base and weight_base can differ in address bits 5:2. Each stream keeps
its own lines, and edge e of a beat takes its index from the index line
holding ``col_base + 4e`` and its weight from the weight line holding
``weight_base + 4e``. The indices of a beat can therefore lie in one line
and its weights in two, or the reverse. A line or half-line end of either
stream does not end a beat, and the first beat of a job ends at the first
line end that either stream reaches. A long node thus gives beats of four
edges whatever the two phases, the same as with equal phases, and each
stream reads the lines holding its own elements once. On a cached table of
8-element INT8 rows, with a 40-cycle latency and no pauses,
``make test-top_review_line_phase_rate`` measured 3.86 edges per cycle with
both arrays on line starts and 3.83 to 3.86 at five unequal phase pairs. A
beat cut at each line end of the other stream would have held the rate to
3.2.

A stream of an aborted job, current or opened early, takes no further lines.
The streamer takes ``job_abort`` through a flop and acts on it one cycle
after it rises.
A job end leaves the streamer only once every line of its streams has returned,
so a record never passes an index or weight read of its job. The check looks
at the lines in flight as of the previous cycle and at a pending demand miss
of the job, because by the time a job end is looked up its streams have taken
every line up to the last or stopped, and only a miss can still allocate.

A beat passes four stages: the generator, the word offsets, the lines touched
and the lookup. The line stage has a spare entry that takes a beat while the
lookup stalls, so the ready of the earlier stages and of the item port comes
from a flop. The ring positions of a beat are added as it enters the lookup
stage, and a beat that arrives before its stream has started takes them one
cycle after the start. A stream records a job two cycles after the walker
sends the range, the second cycle forming the first line address and the line
count. Lookups, the prefetch target and the run-ahead limit compare a line
with the allocation frontier on an 8-bit difference, which holds because a
line looked up lies at most 64 lines behind the frontier and one ahead, and
the end of a stream is found by equality with its line count. The prefetch
events and the stall strobe leave the streamer one cycle after the cycle they
count, and the distance logic takes its inputs one cycle late as well.

Neighbor sampler
----------------

The neighbor sampler takes the place of the index streamer for sampled
jobs. It receives their items and every job end on ``smp_item``, forms the
picks of each node, looks up the index and weight lines that the picks need
and hands gather issue edge beats in the streamer's format on ``smp``. It
has three parts in series (``abx_sampler_gen``, ``abx_sampler_lookup`` with
the pick queue, and ``abx_sampler_beat``).

The node sequencer of the pick generator issues one Threefry block, two
picks, per cycle, so a node of K picks takes ceil(K/2) cycles with no bubble
between nodes. Degree-0 runs, items carrying a walker error, job ends and
nodes of an aborted job pass through the same pipeline as blocks without
picks, so nothing overtakes. Nodes with d at most K without replacement
take the same path and give positions i and i + 1 of a block without using
the generator's words. The pipeline has these stages:

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Step
     - Stages
     - Work
   * - Threefry-2x32-20
     - 26
     - one round per stage, because two rounds with their rotates and xors
       leave no margin at 2.5 ns, and each of the six key injections in a
       stage of its own. The key words of every job, and for each injection
       the word added to x1 with the injection number, are registered from
       the job contexts' seeds, so an injection is one add after a select
   * - multiplicand
     - 2
     - the steps i - K, i + 1 - K and i + 2 - K, then m (j + 1 for Floyd, d
       with replacement) and j for each pick
   * - multiply and shift
     - 4
     - eight 16 by 8 bit products, four 16 by 16 bit partial products, a
       middle sum, an upper sum
   * - Floyd check
     - 1
     - each candidate against the node's earlier picks (up to 63, in 64 x
       32 bits of flops) and against the other pick of the block, including
       the case in which that pick was replaced by its j

The generator's output queue holds 64 blocks in RAM. The sequencer issues a
block only while the queue has room for it, counting the blocks in the
pipeline, so the pipeline never stalls. A block reaches the queue 33 cycles
after it is issued. The pick and pick_replace events leave the Floyd stage,
which forms no pick of a block whose job has been aborted meanwhile.

The pick lookup has three stages: edge numbers, line addresses, and a
lookup stage that looks up, allocates and pushes into the pick queue. Each
lookup handles at most two lines, the index lines of two picks or, in a
weighted sum, the index and weight lines of one pick, so the two picks of a
weighted block are taken one at a time. The line store has 128 entries. Its
tags (line address, job tag, and a live bit cleared at every job end so
that a line of an earlier job never matches) are flops compared in
parallel. Each entry also has a pending flag, a flag per beat, an error flag
and a 10-bit count of the queued picks that use it, and up to two entries
are allocated per cycle. The line data is held twice, in two copies of a
256 x 256 bit RAM with half a line per row, so the beat former can read two
words per cycle. A lookup matches only lines of its own job, so a poisoned
line never fails another job and a line can be read more than once in a
job. There is no sequential prefetch, since the generator runs ahead of the
lookups. The lookup, hit, miss and merge events leave the lookup stage.

Each allocated entry is pushed into one of two 32-entry miss queues, which
feed a request register on the descriptor manager's fifth client
(``ClientPick``). A read names its entry as its destination and returns as
two 256-bit beats. An entry is freed once no queued pick uses it and its
read has returned. A pick that leaves the queue releases its lines through a
register, a cycle before the counts drop, and an entry is freed when its
count equals the release that is landing. Lines are therefore not kept after their last queued pick
leaves, and a pick hits only a line that an earlier queued pick still holds.
Most repeats of a line are merges. A unit run with S2's settings counted 0
hits and 7,513 merges.

Picks wait in the pick queue, 256 entries of two picks (512 picks) in RAM,
which covers the round trip at two picks per cycle. The queue keeps its
head in a fixed register, so the beat former's ready, which depends on the
head's lines, starts at a flop. The beat former takes the queue head once
its lines have arrived, in two stages and a four-entry output queue. It sends the picks in pick order, up to two per beat and never
across a node end, with the conventions of the streamer's beats for
``first``, ``last``, ``kind``, ``slot``, ``pos`` and ``err``. ``pos`` is the
index i of the beat's first pick, lane l carries ``col[b + p_{i+l}]`` and its
weight, and ``lane_edge[l]`` carries ``b + p_{i+l}``, because picks are not
consecutive. ``edge_num`` is the edge of lane 0 and ``split`` the pick count.
A degree-0 run, a job end and an item with a walker error travel in beats of
their own. The beat of a degree-0 run carries the run's length in ``run``,
which is 0 on every other beat. A run has no picks, so its length travels
through the generator and the pick queue in the edge-base field, and the
pick queue keeps its width. A pick whose index or weight line failed starts
a beat of its own with ERR_INDEX_READ or ERR_WEIGHT_READ, which gather issue
applies to lane 0. A weighted sum leaves one pick per beat, one pick per cycle, because two
would need four word reads per cycle, twice the line data RAM and the
lookups. No stated target needs the higher rate.

A job end leaves only once no read of its tag is pending. The sampler takes
``job_abort`` through a flop. Once the abort takes effect it forms no
further pick of the job, each remaining node leaves as one marker beat with
a count of 0, and the job's picks do no lookup. Reset clears the pick queue,
the line store's tags and the generator pipeline.

Gather issue
------------

Gather issue forms ``feat_base + index * feat_stride`` in a three-stage
multiply, checks the index against ``feat_rows``, splits the row into the
64-byte lines it overlaps and allocates one reorder entry per line piece, in
CSR order, up to four per cycle. An item with no read (degree-0 run, job end,
an edge that failed its check or stream read, or any edge after the job
failed or was aborted) takes one marker entry so that the slot end still
reaches the execute side.

The lanes of a beat are decided in CSR order. Each lane yields the entries
of its row, one marker, or nothing (an edge behind a failed edge of its own
slot). A failure in the first slot of a beat therefore turns the first lane
of the second slot into a marker with the same error. The lanes with entries
are packed to the front before the line walk, so the reorder buffer can
receive the entries of two slots in one cycle, each slot ending with its
own ``slot_last``.

Beats come from two sources, the streamer on ``edge`` and the sampler on
``smp``. A queue of job sources, filled by the walker on ``src`` at each job
start, names the source of the oldest job, and gather issue takes beats only
from that source, so jobs keep their order. At a job end it waits for the
job-end beat of both sources, which carry the same tag, consumes both,
passes one on and pops the queue. The job-source queue has four entries
and is popped at each job done. Each source is taken freely until its job
end and is then held until the other's end arrives. The first end to arrive
waits in a register, and once both are in, the end of the source that the
queue names is passed on.

A lane's edge number is ``lane_edge[l]`` on beats of sampled jobs and
``edge_num + l`` on the others. A sampler beat holds at most two picks, so
the beat queue keeps one extra edge number per beat, that of lane 1, and
lane 0 takes ``edge_num``. An assertion checks that ``edge_num`` equals
``lane_edge[0]`` on sampled beats without an error. Each lane's edge number
is formed when the beat is loaded, so the ``edge_num`` of ``rob_meta`` and
the edge of an error are selected rather than added. The edge count event
counts the edges of beats from both sources.

Gather issue takes ``job_abort`` and ``port1_enable`` through flops and acts
on each one cycle after it changes. The edge count event leaves one cycle
after its beat is taken.

Bypassed lines are sent by entry parity (even to port 0, odd to port 1) and
cached lines to the cache bank queues. When ``port1_enable`` changes, gather
raises ``port1_drain`` and holds the reads whose port would change. It
switches and updates ``port1_active`` once the port giving them up reports
``feat_idle``, its own queue for that port is empty and ``cache_busy`` shows
no cache read presented to it. This keeps one writer per reorder bank, and a
read presented to the giving port, which must keep its port until taken, is
issued and returned before the switch.

SAMPLE jobs
~~~~~~~~~~~

A SAMPLE job aggregates nothing. Its picks are formed and looked up in the
sampler as for any sampled job, and gather issue turns its node and
degree-0 beats into records on ``list`` in place of reorder entries and
feature reads. The job end still takes its marker entry and travels through
the reorder buffer. A beat is marked as listed one stage after it is taken,
from the job context (``sampled`` set and op SAMPLE). Its index words go
through the address stages as the base with a stride of 0, so they get the
bounds check of every beat against ``feat_rows`` and leave as the row
address. A listed beat takes no lane in the lane decision and holds the line
walk for one cycle without an entry.

The list former (``abx_gather_issue_list``) registers the beat queue head
every cycle and forms a beat's record in the cycle after the beat leaves the
queue. The pop ends the line walk's longest path, so it loads a single flop
in the list former. The record is pushed into a four-entry record queue,
which drives ``list_valid_o`` and ``list_o``. The beat queue head waits while
the record queue is full, counting a record still being formed, and for
nothing else behind the list. The records are:

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Beat
     - Record
     - Fields
   * - node beat of a SAMPLE job
     - LIST_PICKS
     - ``node``, ``pos`` and ``last`` of the beat, ``picks`` (the beat's
       count), ``index`` (the beat's index words, 0 past the count), ``err``
       and ``err_edge``
   * - degree-0 beat of a SAMPLE job
     - LIST_ZERO
     - ``node``, ``run``
   * - job end of a SAMPLE job
     - LIST_END
     - ``err``, ``node`` and ``err_edge`` of the job's first failed record, or
       ERR_NONE with ``node`` and ``err_edge`` 0
   * - job end of any other job
     - LIST_JOB
     - ``tag`` alone

Every record carries its job's tag, and fields not listed are 0. A node
counter is loaded with ``node_first`` at the job's first listed beat and
steps by 1 after a node's last beat and by ``run`` after a degree-0 beat. A
record fails on its first failing pick in pick order, with that pick's
``lane_edge`` in ``err_edge``. The beat's read error belongs to lane 0,
because the sampler starts a beat at a pick whose line failed, and it takes
precedence over an index not below ``feat_rows`` on the same pick. A node beat
with a walker error and no picks fails with that error. After a failed record
the job pushes nothing until its end, and an aborted job pushes its end
record alone.

Every job end pushes its record in the cycle after it leaves the beat queue.
That is after the job's other records and no later than its marker entry is
allocated, so a LIST_END is never held behind its own job's entries, and a
LIST_JOB record is pushed only once every other entry of its job has been
allocated. The
edge count event counts the picks of SAMPLE jobs as for other sampled jobs.
Gather issue takes a SAMPLE beat per cycle, the sampler's rate, and the
aggregation path keeps its rate and latency.

Feature cache
-------------

The cache has 8 banks selected by line address bits 8:6, each with 8 ways of
64-byte lines, pseudo-LRU replacement and 8 MSHRs of 8 targets. At 128 KB a
bank holds 256 lines in 32 sets with a 34-bit tag, and at 32 KB it holds
64 lines in 8 sets with a 36-bit tag. Gather places up to four requests per
cycle into two-entry lane buffers, from which up to four per cycle enter
five-entry queues, one per bank. Each bank pipeline has four stages:

1. tag and MSHR lookup;
2. hit, miss or merge decision and way choice, pseudo-LRU update;
3. data array read, or miss issue into the bank's read slot;
4. output to the bank's hit queue of four entries, which drains through a
   two-entry source buffer and the switch into the reorder write queues.

The banks sit in eight instances of one module, and the lane buffers, bank
queue accounting, read slots, port arbiters, source buffers, switch,
invalidate and event counts sit in one core module, so that a bank and the
core can each be laid out alone. Neither module has a path from an input
port to an output port within one cycle, as the port budgets require (see
Layout constraints in Abbeyleix-GNN Implementation). The flops below were
added for that reason, and each costs the latency given.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Flop
     - Added latency
     - Effect
   * - lane buffer, two entries per lane
     - 1 cycle on every lookup
     - ``req_ready`` shows only the buffer's room, and pushes into the
       bank queues leave from the buffer heads
   * - bank queue accounting
     - none
     - the core counts each bank queue as the bank's count of the last
       cycle plus its own pushes since, so for one cycle after a pop the
       count is one entry high and that entry stays unused
   * - read slot, one per bank
     - 1 cycle on every fill and non-allocating read
     - a slot takes a read only while empty, so a bank issues at most one
       read every other cycle
   * - source buffer, two entries per hit queue and per fill delivery
     - 1 cycle on every hit and delivery
     - none, the buffer takes one entry per cycle
   * - bank decision events and the core's event counts
     - 2 cycles on the cache events
     - none, since counters are read with no job in flight
   * - invalidate
     - 1 cycle on the clear
     - ``inval_done`` is a strobe in the cycle of the clear

An MSHR is idle, waiting for its read, holding returned fill data not yet
written, or delivering. It owns its line from allocation until the fill
engine writes its fill, and at most one MSHR of a bank owns a given line. A
delivering MSHR no longer owns its line but is still busy, so after an
errored fill a second MSHR can fetch the same line while the first delivers
its poison.

A request reads the tags and the MSHR table in the cycle it leaves stage 1.
Stage 2 decides from that result, corrected by every MSHR allocation, merge,
fill write, tag write and release made since the read, including those of
the cycle of the read and of any cycle in which the request is held in
stage 2.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Seen at lookup
     - State at the decision
     - Outcome
   * - anything
     - tag hit
     - hit
   * - no MSHR of the line, or a tag hit
     - no hit, the owning MSHR has a free target
     - merge
   * - no MSHR of the line, or a tag hit
     - no hit, no owner, an idle MSHR
     - miss, allocates the MSHR
   * - no MSHR of the line, or a tag hit
     - no hit, no owner, no idle MSHR
     - non-allocating read
   * - an owning MSHR with a free target
     - the same MSHR still owns the line and has a free target
     - merge
   * - an owning MSHR with its target list full
     - the same MSHR still owns the line
     - non-allocating read
   * - any
     - no hit, and either the owning MSHR has a full target list that was
       not seen full at lookup, or the MSHR seen at lookup no longer owns
       the line (errored fill)
     - replay from stage 1

A stale miss thus becomes a merge and a stale merge becomes a hit or a
replay. A stale miss never becomes a hit, because every fill belongs to an
MSHR that owns the line and that stage 1 therefore sees. A replay enters
stage 1 ahead of any new request. A replay caused by a full target list
happens at most once, because the new lookup sees the list full. A
non-allocating read goes into the request's own reorder entry and is sent by
entry parity like a bypassed line. No lookup waits for an MSHR or a target
slot.

The pipeline stalls only when a hit in stage 3 finds no room in the hit
queue (see Neighbor reorder), or the request in stage 3 needs a read (a miss
or a non-allocating read) and the bank's read slot is still full, because
its port has no free ID or the read is held back during a port-1 change
(below). Stages 1 to 3 then hold while stage 4
drains, and the fill engine and releases go on.

Fills of bank b use feature port b mod 2, or port 0 when port 1 is not
active. The core chooses the port of a full read slot from ``port1_active``
in every cycle in which it presents the read. While ``port1_drain`` is high
it holds back an odd read (a fill of an odd bank or a non-allocating read of
an odd entry), whose port would change, unless the read was already
presented in the previous cycle. A presented read keeps its port and payload
until the port takes it, because the setting cannot change while
``cache_busy`` shows it. The core takes ``port1_active`` and ``port1_drain``
into flops and registers ``cache_busy``. The flag for a cycle is formed in
the cycle before from the slots as they will be, and while a change is
pending it counts an odd read for both ports, so it shows every read that
can be presented in its cycle.

A bank handles one fill at a time. It delivers the line to the targets of
the current fill one per cycle, in merge order, from a fill register, and
only when no delivery is left does it take the next returned fill, lowest
MSHR number first. That fill and its line are picked a cycle ahead into
flops, so a read return reaches the arrays one cycle after the MSHR has
recorded it. An OKAY fill writes data and tag in one
cycle. The write waits while stage 3 holds a hit, because the data array has
one port, or while stage 2 holds a request that hits the victim way. Stage 1
takes no new request while the write waits, so the wait lasts at most two
cycles, except in a bank stopped by a port-1 change, whose fill writes wait
until the switch (see Port-1 change). A merge decided in the cycle in which
its fill is written still joins the target list. An errored fill (SLVERR or
DECERR) writes neither data nor tag and does not wait. It delivers poisoned data to each target,
one per cycle. The data array holds no poison bit.

An MSHR is released after its last target has been delivered, once no
request in stage 2 recorded it at lookup.

The command processor raises ``inval_req`` once no cache job is in flight.
From the next cycle on the core accepts no request and stage 1 takes none.
The core raises the clear, which is also the ``inval_done`` strobe, in the
cycle after it finds every bank pipeline empty, every MSHR idle and its own
buffers empty, and the banks then clear every valid bit (held in flops). No fill or non-allocating
read is outstanding at the clear, so no line read before it is installed
after it.

On abort the banks finish every lookup they have accepted. Reorder entries
of the aborted job keep their reads, receive their data, good or poisoned,
and retire in CSR order ahead of the closing job end.

The protocol models check these rules cycle by cycle at the smallest size at
which requests collide. Protocol Models lists what they leave out.

Port-1 change
-------------

A write to CTRL takes effect in the cycle after its AW and W handshakes,
and the register port raises BVALID one cycle later
(``make test-top_review_port1_bound`` logs the distance). Gather issue must
hold every read whose port would change, and the read slots of the cache
must see ``port1_drain``, no later than the first cycle in which BVALID of
the write is high, that is within one cycle of the write taking effect. From that
cycle on, port 1 takes only the reads committed to it before, which gives
the specification's bound on AR transfers after a write clearing
port1_enable.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Reads committed to port 1
     - Default build
     - ``CACHE_KB`` = 0
   * - reads of bypassed jobs in gather's queue for port 1
     - 4
     - 4
   * - reads taken by the port-1 read manager and not yet transferred on AR
     - 2
     - 2
   * - a fill of an odd bank or a non-allocating read of an odd entry
       presented by a read slot in the previous cycle, one per bank
     - 8
     - 0
   * - total
     - 14
     - 6

Port 1 takes at most one AR per cycle, and each read it takes frees a place
that gather or a bank can fill again in the same cycle. Every cycle by which
the hold lags the first BVALID cycle can therefore add one transfer, so the
bound holds only with the hold in place by then.

Gather issue takes the CTRL bit through a flop and compares the copy with
its ``port1_active`` flop, so its hold starts in the first BVALID cycle. The
cache core does not wait for gather. It compares the CTRL bit itself with
``port1_active``, both flops of their units, and takes the result into a
flop, so its read slots also hold from the first BVALID cycle, the latest
cycle that the bound allows. Each side thereby has a register at its
boundary (see Layout constraints in Abbeyleix-GNN Implementation), and
neither hold waits for the other.

While the change waits for its drain point, a bank whose read slot holds
back a read stops once its stage 3 holds a further read. Its stages 1 to 3
take nothing further, hits included, and its fill writes wait. Fills of the bank that return meanwhile are written into
their MSHRs' line data, which take a return from each port in every cycle,
and stay there as returned fill data not yet written, at most one per MSHR
of the bank. No return is stalled. Requests for the stopped bank collect in
its five-entry queue, and once that is full gather issue holds at the next
request for the bank. The bank's hit queue keeps draining into the reorder
buffer, and the other banks go on.

The stopped bank resumes at the switch, so its fills wait for the giving
port to drain:

- when port 1 is disabled, no new read goes to port 1, and the switch
  follows once the reads committed to it (at most 14) have been transferred
  and the last of them has returned, one port-1 round trip after its last
  AR, plus any AR backpressure on port 1 before that;
- when port 1 is enabled, port 0 keeps taking the reads that stay on it
  until issue stops, at the latest when the reorder buffer is full behind
  the entry of the held read, which cannot retire before the switch, or the
  destination slots run out. The switch follows one port-0 round trip after
  the last AR of port 0.

The giving port drains on its returns alone, which are never stalled, so a
waiting change cannot deadlock the engine, and results do not depend on
when it switches.

AXI read managers
-----------------

Each manager keeps its IDs in a free-list FIFO and an ID table that maps an
ID to its client and destination. A client request takes an ID only when one
is free, so the destination of every return (a reorder entry, an MSHR, a
line of the index buffer, a row-pointer line or the descriptor buffer) is
already reserved when the AR is sent. Returns are routed and written the
cycle they arrive, and RREADY stays high. RLAST returns the ID to the free
list at the end of its cycle, and the ID can be issued again from the next
cycle. ``idle`` reports that no ID is in use and ``beat`` strobes the
counters.

``req_ready`` is driven from flops, so no path runs from an input port of the
manager to an output port. In each cycle ready is offered to one client at
most, chosen round robin from the clients that were valid in the previous
cycle, starting after the client that holds the grant. A client whose request
waits keeps the grant until the request is taken. A client that keeps
requesting alone therefore has a request taken in every cycle, and clients
that keep requesting together share that rate. The descriptor instance has
five clients (descriptor, row pointer, index, weight and pick) and each
feature instance two. The client inputs are padded with idle inputs to a
power of two (eight on the descriptor port), so a grant index never reads
past them, and the assertion ``GrantBeyondClients`` checks that no grant
names a padded input.

Ready is raised only when an ID will be free and the two-entry AR queue will
still hold no more than two reads with the request that may arrive, counting
the AR transfer of the current cycle. A request that is taken goes straight
into the AR queue with its ID, so at most two reads are taken and not yet
transferred on AR. The port-1 bound (see Port-1 change) counts on this. With
ARREADY held high the queue holds one read and the manager sends one AR per
cycle.

The ID table is written when a request is taken and read when a beat
arrives, so an ID that returns and is taken again at once routes its next
return to the new destination. A return on an ID that is not outstanding is
a fault of the environment. It fires the manager's assertion
``ReturnWasOutstanding`` in simulation, and an ID past the end of the table
reads destination 0 in simulation and in the netlist alike.

Execute side
============

Neighbor reorder
----------------

The reorder buffer has ``ROB_ENTRIES`` 64-byte entries in 8 banks by entry
number bits 2:0, each bank one one-read, one-write array for data and
another for metadata, with valid bits in flops. Port returns are registered
as they arrive and write their bank in the next cycle, and since port p only
writes entries of parity p, each bank has at most one port writer. Cache
outputs pass an 8 by 8 switch into small per-bank queues that lose to port
writes and stall the cache pipeline when full. Queue b holds entries of
reorder bank b only, so each bank takes its own queue without a further
choice. The ready of queue b comes from flops. It is asserted, whether or not
the queue offers a write, in every cycle after the first one out of reset in
which no registered port write holds bank b. Retire reads up to 8 consecutive valid
entries per cycle, one per bank, limited to 128 useful bytes, attaches the
slot facts from the slot table and hands the beat to unpack. The eight
entries of a beat belong to at most eight consecutive slots, so the slot
table is split into eight banks by slot number bits 2:0, each read once per
cycle. It is written one cycle after the walker's ``slot_info``.

The 128-byte limit is evaluated a cycle ahead. The byte counts of the 16
entries from the head are held in flops in lane order, and for each of the
nine counts that the select can take, the lanes that fit in the next beat
are formed from them. The count taken then picks one of the nine results.
An entry can retire in the cycle after its cache write, in the second cycle
after its port write, and a marker in the second cycle after its allocation.
A slot is freed (``slot_free``) in the cycle after the retire beat that
carries its last entry is accepted, because the acceptance follows the ready
of unpack.

The allocation pointer, the write switch and the banks are placed in
``abx_neighbor_reorder``. The byte budget, the retire select and the head
pointer form ``abx_neighbor_reorder_select``, and the read stage, the slot
table and the output buffer form ``abx_neighbor_reorder_retire``.

Each entry that carries a read is written exactly once, by stage 4 of a
cache bank (hit), by a fill delivery (MSHR target) or by its port
(non-allocating or bypassed read). A marker entry is never written. Retire
frees an entry only after it has been written.

Unpack
------

Unpack aligns row bytes with a funnel shifter, converts BF16 to FP32 and
INT8 to INT32, replaces NaN lanes with the canonical NaN and builds lane
groups. Long rows give one chunk of 64 lanes per group, or half a chunk when
only one line of it has arrived. Short rows are placed k to a group in row
slots of S lanes. Their bytes are rotated in two steps: by the offset within
the line as the retire beat enters unpack, and by the row's place in the
group, a multiple of 8 bytes, as the beat leaves the two-beat queue.

The retire beat is registered as it is accepted, together with the row
length, input format, row slot and grouping (filled, packed or neither) of
each lane's job, and the intake logic works from that register. Each lane's
row moves are decoded before the register as well. For every free row before
the lane they give the free row after it (one-hot) and, for a packed node,
the row that the piece takes and whether it completes or breaks the group.
Behind the register only the scan over these maps and the final selects
remain. Each lane forms its piece's place for every free row that the scan
can hand it, so the scan's result only selects. The register and the queue behind it hold three beats,
so the retire ready is formed from flops and still takes a beat in every
cycle in which the queue's head leaves. Every output of unpack comes from a
flop. The register, the per-lane conversion (``abx_unpack_lane``), the row
placement and the queue form ``abx_unpack_intake``. Behind the queue, the
group logic keeps the bytes of the open group (``abx_unpack_merge``) and the
row slots of short rows (``abx_unpack_rows``).

For sum, weighted sum and mean on rows of 32 lanes (k = 2) and on long rows
every group holds rows of one node, edge j of the node in row j mod k, and
the first error of a node travels with its last group.

For these operations on rows of 8 and 16 lanes, groups are packed. A node's
rows sit in aligned blocks, and its groups before the last are full groups
that start at row 0. A node of more than k/2 edges starts a new group. A node
of at most k/2 edges starts at the next multiple of its block (2^ceil(log2 d)
rows, two at least) after the rows in use, and starts a new group when the
block does not fit. When a node ends, the next free row is moved to the end
of its last block, and a group leaves once that reaches row k. A node of more
than eight groups always ends its group, because its last group adds into a
partial that already holds a value (see Reduction). The row of every piece is
assigned as the beat enters, by the same log-tree scan as for max and min,
each retire lane mapping the free row before it to the free row after it.
The first piece of a node that does not fit is an event that closes the open
group without itself and opens the next one.

A packed group carries, like a filled one, the slot facts, node-end flag and
first error of every row, and names in ``info`` and ``group`` the node on
row 0, the only one that can have groups before this one. A marker that meets
rows of ended nodes closes them in the same cycle with ``marker_tail`` set.
A marker that meets only the rows of a failing node drops them and carries
their first error, or its own if they have none.

Two cases that the specification allows to share are not shared. A block
is never one row, so a node or last group of one row takes two rows and
32-lane rows, with two rows per group, never share. The last group of a node
of more than eight groups leads no shared group. Both lose few row positions
at the degrees where sharing matters, and they spare a delay line of 64
lanes and a second pool write per group.

For max and min a row takes the next free row of the group, whatever its
node, so a group leaves only when its k rows are full. Each row carries the
slot facts of its node, a node-end flag and the first error of its pieces.
The row of every piece is assigned as the beat enters, before the queue,
by a scan over the eight retire lanes in a log tree, in place of the row
that its edge number would give. A marker (a degree-0 run, a
failed edge or a job end) that meets open rows closes them in the same
cycle: the group leaves with its rows and the marker's facts
(``marker_tail``), so the marker costs no cycle of its own. Such a marker
carries only its own error, because every row carries its own.

Reduction
---------

The reduction unit has 64 FP32 lanes, each with a multiplier for edge
weights (4 stages), a three-level pairing tree of adders (4 stages each)
and comparators for max and min, and the accumulate adder (4 stages).
Partials live in a pool of 64 words of 64 lanes. Group g of a node adds
into partial ``g mod P``. The same word is revisited no sooner than 8 cycles
later (P groups of C chunks each), which covers the loop of one-cycle read,
4-stage add and write. A node takes ``min(P, G) * C`` words, at most 16.
Sums and every long-row job take this path, one node per group apart from
the packed groups below. Max and min
on long rows run through the same partials with comparators in place of
the adders. For INT8 weighted sums each FP32 weight is converted here to a
saturating 16-bit fixed-point value with the job's fraction bits, and the
INT8 lanes are multiplied by it exactly in INT32 in the multiplier's four
stages. The weight of each block of eight lanes is picked from the group's
row weights when the op is issued, so the multipliers need no row select.
The first multiplier stage compresses the significand partial products to a
sum and a carry word, and the second adds them as a carry-select adder of
two halves.

A packed group of a sum takes the same path. Its node on row 0 is handled
as in a group of its own, and every node that ends after it is a
follower of one group, whose rows all lie in this group. Each node's block is
taken from the tree level that closes it, so that it holds exactly the
pairing tree over that node's rows, and is placed at the lanes of its first
row. The pair sums of 16-lane rows are delayed 4 cycles, and the pair and
quad sums of 8-lane rows 8 and 4 cycles, to reach the tree's exit together
with the group (10,240 flops). The group is always the first write of its
word, because the node on row 0 has at most eight groups and so writes its
last partial, the last word it reserved. Followers reserve no word: each
gets ``pool_base`` of that word, ``lane_base`` of its first row and one
partial. The node on row 0 then releases one word fewer and the last
follower releases the shared word. Up to five results (four nodes and a
marker) are pushed for one group, and the group waits until the node-result
queue has room for all of them.

Max and min on short rows take a second path, because their groups hold
rows of several nodes. A segmented scan of three comparator levels, one
level per cycle, leaves in every row the maximum (or minimum) of its
node's rows up to it. Row r at level l takes row ``r - 2^l`` only when no
node starts between them, so a node never sees its neighbours' rows, and
the scan is exact only because the order of max and min is free. Lanes
enter the scan as order keys, formed as the group enters the tree, so every
level needs one unsigned compare. An FP32 key folds the magnitude below zero
for a set sign, which places -0 below +0, and an INT32 key has its sign bit
flipped. A NaN is carried beside its key as a flag, and a lane that takes a
NaN leaves as the canonical NaN. At the
end of the scan one more cycle joins a node that continues from the
previous group with the open value (one register of 32 lanes), and the
value of a node that continues into the next group becomes the new open
value. A group in which any node ends takes one pool word, written once.
Each node that ends in it gets ``pool_base`` of that word, ``lane_base`` of
its last row (``r * S``) and one partial, and the last of them carries the
release of the word. A node thus costs one pool write and one read whatever
its degree, and a node that continues takes no word until it ends.

Groups enter through a two-entry skid buffer, so the ready toward unpack is a
register and no path from the group port reaches the issue logic. A group
spends one cycle more in the unit and the rate is unchanged.

The tree registers every op and path input as it enters, and the rest of the
unit registers the tree's results as they return, so that each side of the
boundary meets its own port budget. The row width is decoded as the path
setting enters, and the level-1 operands, with the identity in place of an
absent row, are picked into a register of their own a cycle before the
adders, so that the path setting and its fan-out to every lane stay out of
the adder stages. A full row passes through the same register as two
halves. The scan is therefore two cycles longer than its own levels and
every other path three, and the ops in flight are delayed alike because they
share one path setting. On 8-lane rows the operands place pair blocks 1 and 2
swapped, so that level 2 always adds lane n to lane 16 + n and needs no
select, and the block delays undo the swap. The tree busy event is registered before it leaves the unit
and is counted one cycle late.

Node results wait in a queue of 32 that takes up to nine results per cycle
(one per node ending in the group and one for a marker) and offers the first
four to normalization once the writes of their groups have landed. The
results of an issued group are registered once before they are written into
the queue entries. An op counts as pending until it lands. A data op whose
path (weights, tree depth or scan) differs from the ops in flight waits
until they have landed, so the accumulate stage of the sums and the end of
the scan never write the pool in the same cycle. Results pass to normalization in order, up to four
per cycle on lanes that are valid from lane 0 up, with markers and failed
nodes passing as results too. Normalization asserts ready on as many lanes
as its own queue has room for, from lane 0 up, so the lanes taken are always
the first ones.

A group is accepted only when every result that it will push fits in the
free entries of the queue, and a filled group that takes a pool word only
when a word is free. The free count drops when results are pushed at issue,
registered pushes included, and rises only when normalization takes results.
A group that does not fit waits at the input whole, so no result is pushed in
part or lost. Every result in the queue belongs to an ended node or a
marker whose ops are issued and land at most 25 cycles after issue, so the
queue drains whenever normalization takes results, whatever waits behind it. A burst of degree-1
max or min nodes on 8-lane rows (eight results per group) fills the queue
with four groups while they are in the scan, and then holds unpack back until
results leave.

``abx_reduce`` contains two modules, each laid out on its own: the tree
(``abx_reduce_tree``, with the multipliers, the pairing tree and the scan
``abx_reduce_scan``) and the rest of the unit (``abx_reduce_core``). In the
core the modules follow the stages. ``abx_reduce_skid`` holds the group
input, ``abx_reduce_issue`` admits groups, keeps the pool count and forms the
ops, and ``abx_reduce_results`` forms the node results of each group.
``abx_reduce_accum`` times each op's path through the tree and holds the
block delays (``abx_reduce_blocks``), the accumulate stage, the open value
and both pool copies, and ``abx_reduce_queue`` holds the node results.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - ``node_result_t`` field
     - Meaning
   * - ``info``
     - slot facts of the node, degree-0 run or job end
   * - ``pool_base``
     - first pool word of the node
   * - ``lane_base``
     - first lane of the node's value in each of its words, 0 for long rows
       and for sums led by the node, ``r * S`` for a follower on row r
   * - ``partials_used``
     - words read per chunk (``min(P, G)`` for sums, 1 for max and min on
       short rows and for followers, 0 for markers and nodes without data)
   * - ``release_words``
     - pool words that normalization releases, in allocation order, when it
       finishes the node. A word shared by several nodes is released by the
       last of them
   * - ``err``, ``err_edge``
     - first error of the node and its edge

Normalization and pack
----------------------

Normalization is sized to the write port, which drains one 64-byte line per
cycle (16 FP32 or INT32 lanes, 32 BF16 lanes). Node results enter a queue of
8 that takes up to four per cycle, so a burst of finished nodes from the
reduction does not hold the tree. A node starts only after its last entry
has retired without error, so a failing node writes nothing.

The node's words are read through the second copy of the pool, one word per
cycle, and combined in the fixed order by three pairing levels of 32 lanes
each. A level works on half a word per cycle. A chunk of more than 32 lanes
takes its lower half in the cycle its odd or last word arrives and its upper
half in the next, so in that next cycle the reader takes no word that is odd
or last. A short row is combined only in the half that holds its row slot
(``lane_base``), and is moved down to lane 0 after the last level. Several
nodes can therefore share one pool word, each reading it in turn. Every half
chunk becomes one entry of at most 32 lanes, and the reader reserves space
for it in a queue of 32 entries before the first read.

Short rows that end in the same half word can share an entry, so that rows
shorter than a line leave at up to one line per cycle. The reader takes up
to four results from the head of its queue in one cycle when all of them are
nodes of one job with one partial in use and no error, end in the same half
of the same pool word, have consecutive node numbers, and only the last of
them may release a word. A mean node must also have a degree of 1 to 8. The
job must allow it as well. Its rows must fill their slot exactly (8 or 16
elements), an output row must be 16 or 32 bytes, the output stride must
equal the row size, and the output base must be a multiple of the row size.
Each result is compared with the one before it as it enters the queue, and
the outcome is kept as a side bit of its entry, so the head only chains
these bits. The half word is read
once, and after the last level the 8-lane units of the rows are moved down
to lane 0 one after another, so the entry holds the rows back to back.

The pool word is registered as it arrives, and the second and third levels
register their inputs, so the combine takes 15 cycles. The degree reciprocal
is formed from a table, two Newton-Raphson steps and a final correction (13
stages), so that it equals the integer
definition exactly. Every multiplier of this unit takes two stages: the
partial products are compressed to a sum and a carry word in the first and
added by a prefix adder in the second. One such multiplier forms each node's
factor, the job's INT8 scale (1.0 for FP jobs) times the reciprocal, which
therefore waits in its queue for two cycles at least. Thirty-two seven-stage
scalers multiply the FP32 or INT32 lanes of an entry by it exactly and round
once to the output format, with ReLU applied before the rounding. Degree-0 runs are
expanded into zero rows. The queue emits output pieces of up to 64 bytes, one
per cycle, so an entry leaves as one piece in BF16 and as two in FP32 or
INT32.

A mean node of short rows with one partial and a degree of 1 to 8 takes its
reciprocal from an 8-entry table instead, indexed by the low three bits of
the degree and built at elaboration from the same definition. Each 8-lane
unit of an entry has its own table read and factor multiplier, so every row
of a shared entry is scaled by its own reciprocal in the same cycle. The
table read starts two cycles before the entry's value reaches the scalers,
and its factors are ready when the scalers take them. The reciprocal unit and
its queue serve the other mean nodes.

The unit reads job contexts only from registered copies, so no path runs from
the job-context input to a port. The reader copies the fields it needs
(operation, input format, row shape and descriptor status) as it takes a
node. The scaling and output stages read a copy of every context that is
registered one cycle late, and the job scale behind it is registered once
more. A context is written before its job starts and does not change until
the job completes, and the first read of these copies comes at least two
cycles after the reader takes the job's first node, so every copy is current
when it is read. An assertion checks that the copy matches the input from
the cycle after that node is taken until the job's end leaves the unit. The
reader also takes an abort one cycle after it is raised, and the pool read
address leaves from a register that steps with the partial and chunk counts.
The abort is taken only as a node starts, because a mean node cut after its
first chunk would leave its factor in the queue for the next mean node. The
rest of a node that is being read when the abort comes is read and passed on,
and writeback starts no burst of it.

An entry of several rows is cut at line ends, so that each of its pieces
holds whole rows of one line. The piece names its first node and gives the
number of further rows in ``extra_rows``. Because such rows are 16 or 32
bytes and start at a multiple of their size, the line offset of a row
follows from the output base and the low bits of its node number, and no
multiplier is needed. Pieces are not joined across entries, so an entry
whose first row starts in the middle of a line leaves one piece more than
its lines. The following rates were measured with results offered on every
lane and no stalls (``make test-unit_norm``).

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Rows
     - Pieces per cycle
     - Rows per cycle
   * - 8 BF16 elements, eight to a word, shared entries
     - 1.00
     - 4.00
   * - 8 FP32 elements, eight to a word, shared entries (degree-1 max)
     - 1.00
     - 2.00
   * - 8 BF16 elements, eight to a word, shared entries (mean of degree 1 to 8)
     - 1.00
     - 4.00
   * - 8 FP32 elements, eight to a word, shared entries (degree-1 mean)
     - 1.00
     - 2.00
   * - short rows that may not share an entry
     - 1.00
     - 1.00

The combine takes the following cycles per chunk of a node with u partials in
use.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Rows
     - Reads per chunk
     - Cycles per chunk
   * - short, any partial count u
     - u
     - u
   * - long, chunk of up to 32 lanes
     - u
     - u
   * - long, more than 32 lanes, u even
     - u
     - u
   * - long, more than 32 lanes, u odd
     - u
     - u + 1

Writeback and counters
----------------------

Writeback combines pieces that fall in one line into one beat with strobes,
and consecutive lines into INCR bursts of up to 16 beats that end at a 4 KB
boundary, at a gap or at a job end. It holds a burst until its length is
known, so burst boundaries never depend on timing. All writes use one AWID,
and responses come back in order. A piece that carries several whole rows
of one line counts as all of those rows ending in that line, and the line's
first node is the piece's first node. Rows written and the failing node of
a write error therefore follow the same rules as for pieces of one row.
After a job's end and its last row
response it writes the completion record and reports the record response on
``cpl_done``. The record takes the job's fields (``job_id``, ``ring``,
``ring_index``, ``cpl_index``, the check bits and the descriptor status) from a
copy of the job contexts that is registered every cycle, so the W channel has
no path from the job-context input. A record follows its job's start by far
more than one cycle, and the tag is not reused before ``cpl_done``, so the
copy is current, which assertions check at the record's address and beat.
On a row error it starts no further burst of that job. The 30 counters of
64 bits sit here, incremented from the ORed event strobes and read by index
with one cycle of latency. The strobes are registered on entry, so a counter
grows one cycle after the strobe, and a strobe that meets a
counter clear is dropped. Each counter is kept in two halves of 32 bits. The
upper half steps when the lower one wraps, which a flop of the lower half's
bits 31:4 predicts, so a read always sees the whole count.

The unit is split into submodules along its pipeline.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``abx_writeback``
     - list queue and job-end order, address stage, write schedule, W and B
       channels, rows written
   * - ``abx_writeback_rows``
     - row former of SAMPLE jobs
   * - ``abx_writeback_combine``
     - row addresses, combining pieces into lines
   * - ``abx_writeback_burst``
     - runs of lines cut into bursts, line data queue
   * - ``abx_writeback_jobs``
     - per-job state, record status, context copy, record beat and
       ``cpl_done``
   * - ``abx_writeback_counters``
     - the 30 counters

SAMPLE jobs
~~~~~~~~~~~

A SAMPLE job (``sampled`` set and op ``OP_SAMPLE`` in its context)
aggregates nothing, so normalization hands writeback only its job end. Its
rows come from gather issue as list records (``list_rec_t``), which enter a
list queue of four entries in flops. Gather issue pushes the records in
dispatch order. A LIST_PICKS record carries up to two index words of one
node, a LIST_ZERO record one run of degree-0 nodes, and every job end gives
exactly one record, LIST_END for a SAMPLE job and LIST_JOB for any other job
(INVALID and fetch-error jobs included).

The row former ``abx_writeback_rows`` serves LIST_PICKS, LIST_ZERO and
LIST_END whenever they are at the head of the list queue. It has two row
buffers of 64 words. Picks are written into the buffer being filled at their
positions, and the last record of the node closes the row, which then waits
in order to be sent while the other buffer fills. A LIST_ZERO record closes
an entry that uses no buffer. The row at the head leaves as pieces of up to
16 words (64 bytes), one per cycle from an output register, in the piece
format of normalization. ``row_off`` is 64 times the piece index, ``nbytes``
is 64 except on the last piece of the row, and ``row_last`` marks that last
piece. Word i of the row is the pick at position i for i below d' and
0xFFFFFFFF from d' to K - 1, and every word of a degree-0 row is 0xFFFFFFFF.
The padding is applied as a piece is read out, so a buffer is never cleared.
A run of c nodes leaves as c rows of consecutive nodes.

Pieces of the row former take priority at the combiner input. They join the
combining path ahead of the address arithmetic, so bursts, rows written, the
ROWS counter, write errors and abort act on SAMPLE rows exactly as on other
rows. A node with d' = K = 64 takes 32 list records and leaves as 4 pieces.
Because one buffer fills while the other is sent, rows of one line each
leave at one piece per cycle when each takes a single record, which is the
rate of the write port.

A record with an error fails its node. The row being formed is dropped, and
so is every later record of the job up to LIST_END. Records of a job whose
abort input is high are dropped as well, and a row of that job that has not
started is dropped before its first piece, so no row is cut short by the
row former. LIST_END is taken only when both buffers and the output
register are empty. It is then held until the job end of the same job
passes, and no further record is served while it is held.

Job ends
~~~~~~~~

Pieces of normalization are taken as before, except a job end.

- The job end of a job T other than a SAMPLE job is taken only together
  with LIST_JOB at the head of the list queue, which is popped with it.
  ``JobEndMeetsListJob`` checks that the head is LIST_JOB with the tag of T.
- The job end of a SAMPLE job S is taken only while the LIST_END of S is
  held, and it releases that LIST_END. ``SampleEndAfterListEnd`` checks the
  tag. When the err of LIST_END is not ERR_NONE, the job end goes on with
  status ERROR, that err, err_node set to the node of LIST_END and err_edge
  to its err_edge. Otherwise the status carried on the job end stands, and
  the record follows the usual order of write error, job-end status and
  abort.

Because LIST_END waits until every row of S has left the row former, and
rows of later jobs cannot pass the job end of S, rows and records stay in
job order. ``RowSourcesMeet`` checks that a piece of the row former and a
row piece of normalization are never offered together.

Further assertions check that the records of a job arrive in order
(``PicksStartNode``, ``PicksFollow``, ``PicksBeforeLast``, ``RunInsideNode``,
``EndInsideNode`` and ``RecordAfterFailure``), that LIST_PICKS, LIST_ZERO and
LIST_END name a SAMPLE job and LIST_JOB any other job
(``ListRecordsOfSample`` and ``ListJobNotSample``), and that the list input
and the pieces of the row former hold while stalled (``ListInHeld``,
``ListHeld`` and ``RowPieceHeld``).

The list queue cannot deadlock against writeback or the execute side.

- The list waits on the execute side only through LIST_JOB of a job T,
  which is popped with the job end of T. Gather issue pushes LIST_JOB(T)
  after allocating every reorder entry of T, so the pieces and the job end
  of T reach writeback without further help from gather issue.
- The execute side waits on the list only at the job end of a SAMPLE job S.
  LIST_END of S is pushed no later than the reorder entry of that job end,
  behind records of older jobs only. Those records drain by the first rule
  or through the row former, which needs nothing but the combiner, so
  LIST_END of S reaches the head and is taken.

Both rules rest on the list and the job ends being in the same job order,
which ``JobEndMeetsListJob`` and ``SampleEndAfterListEnd`` check at every
job end.

Storage
=======

Arrays that are written and read one word at a time sit behind the RAM
wrappers ``abx_ram_1p`` (one port) and ``abx_ram_1r1w`` (one read and one
write port). Queues use ``abx_fifo``, which keeps its words in
``abx_ram_1r1w``. A wrapper keeps an array of up to 4,096 bits in flops and
tiles a larger one over the platform macro shape that wastes the fewest bits,
the fewest tiles deciding a tie. One-port arrays map to fakeram7 macros and
two-port arrays to fakeregfile macros. The shape tables and the tiling choice
are kept once, in the package ``abx_ram_pkg``, for both wrappers. A queue in
macros also holds two words in output flops, because the macro answers one
cycle after the read. A flop array or queue whose depth is not a power of two
(the ID tables and ID free lists at 192 entries) reads 0 for an address past
its end, so synthesis and simulation agree on every read.

Arrays that take or give several words in one cycle, or hold only a few
words, are flop arrays of their unit whatever their size. These are the job
contexts and their copy in normalization, the row-pointer window, the cache
bank's request queue and MSHRs, the cache core's read slots, the slot table,
the reorder byte counts and output buffer, unpack's input queue, the
node-result queues of the reduction and normalization, the sampler's Floyd
set and line store tags, writeback's row buffers of SAMPLE jobs, and the
counters. The reduction's block delays are
shift registers in flops.

The default build places the arrays below in macros. Before the sampler,
``make synth-default`` listed the same 324 macros: 64 fakeregfile_128x64,
155 fakeregfile_32x46, 89 fakeregfile_64x64 and 16 fakeram7_256x256. The
sampler's arrays in the last three rows add 20 fakeregfile_128x64 and 2
fakeregfile_64x64.

.. list-table::
   :header-rows: 1
   :widths: 30 16 14 14 26

   * - Array
     - Unit
     - Words x bits
     - Ports
     - Macros per array
   * - index buffer, per stream (2) and beat half (2)
     - index streamer
     - 64 x 256
     - 1 read, 1 write
     - 4 fakeregfile_64x64
   * - cache data, per bank (8)
     - feature cache bank
     - 256 x 512
     - 1
     - 2 fakeram7_256x256
   * - reorder data, per bank (8)
     - neighbor reorder
     - 128 x 512
     - 1 read, 1 write
     - 8 fakeregfile_128x64
   * - reorder metadata, per bank (8)
     - neighbor reorder
     - 128 x 142
     - 1 read, 1 write
     - 16 fakeregfile_32x46
   * - accumulator pool, two copies
     - reduction core
     - 64 x 2,048
     - 1 read, 1 write
     - 32 fakeregfile_64x64
   * - entry queue
     - normalization
     - 32 x 1,197
     - 1 read, 1 write
     - 27 fakeregfile_32x46
   * - line queue
     - writeback
     - 64 x 576
     - 1 read, 1 write
     - 9 fakeregfile_64x64
   * - line store data, two copies
     - neighbor sampler
     - 256 x 256 (half a line per row)
     - 1 read, 1 write
     - 8 fakeregfile_128x64
   * - pick queue
     - neighbor sampler
     - 256 x 119 (2 picks per entry)
     - 1 read, 1 write
     - 4 fakeregfile_128x64
   * - generator output queue
     - neighbor sampler
     - 64 x 126 (one block)
     - 1 read, 1 write
     - 2 fakeregfile_64x64

Every other RAM wrapper and queue of the default build keeps its words in
flops. They are listed below with the arrays of about 1,000 bits or more
that a unit writes directly. Pipeline and holding registers are not listed,
apart from the block delays.

.. list-table::
   :header-rows: 1
   :widths: 30 16 14 26 14

   * - Array
     - Unit
     - Words x bits
     - Ports
     - Written as
   * - descriptor buffer, per ring (4) and beat (2)
     - command processor
     - 4 x 256
     - 1 read, 1 write
     - wrapper
   * - job contexts
     - command processor
     - 4 x 613
     - 1 write, every word read
     - unit
   * - completion record queue
     - command processor
     - 4 x 113
     - 1 read, 1 write
     - queue
   * - row-pointer window
     - CSR walker
     - 16 x 512
     - 1 write of 256 bits, two 32-bit reads, one line read
     - unit
   * - job queue
     - CSR walker
     - 4 x 18
     - 1 read, 1 write
     - queue
   * - walk job queue
     - CSR walker
     - 4 x 2
     - 1 read, 1 write
     - queue
   * - pointer read count queue
     - CSR walker
     - 4 x 32
     - 1 read, 1 write
     - queue
   * - item queue, per item output (2)
     - CSR walker
     - 4 x 245
     - 1 read, 1 write
     - queue
   * - job-source queue
     - CSR walker
     - 4 x 3
     - 1 read, 1 write
     - queue
   * - descriptor request queue, per stream (2)
     - index streamer
     - 4 x 56
     - 1 read, 1 write
     - queue
   * - edge-beat queue
     - index streamer
     - 4 x 514
     - 1 read, 1 write
     - queue
   * - request queue
     - gather issue
     - 8 x 486
     - 1 read, 1 write
     - queue
   * - job-source queue
     - gather issue
     - 4 x 3
     - 1 read, 1 write
     - queue
   * - cache lane queue, per lane (4)
     - gather issue
     - 2 x 60
     - 1 read, 1 write
     - queue
   * - port queue, per feature port (2)
     - gather issue
     - 4 x 59
     - 1 read, 1 write
     - queue
   * - AR queue, descriptor port
     - AXI read manager
     - 2 x 54
     - 1 read, 1 write
     - queue
   * - ID table, descriptor port
     - AXI read manager
     - 64 x 11
     - 1 read, 1 write
     - wrapper
   * - ID free list, descriptor port
     - AXI read manager
     - 64 x 6
     - 1 read, 1 write
     - queue
   * - AR queue, per feature port (2)
     - AXI read manager
     - 2 x 56
     - 1 read, 1 write
     - queue
   * - ID table, per feature port (2)
     - AXI read manager
     - 192 x 12
     - 1 read, 1 write
     - wrapper
   * - ID free list, per feature port (2)
     - AXI read manager
     - 192 x 8
     - 1 read, 1 write
     - queue
   * - tags, per bank (8) and way (8)
     - feature cache bank
     - 32 x 34
     - 1
     - wrapper
   * - request queue, per bank (8)
     - feature cache bank
     - 5 x 60
     - up to 4 writes, 1 read
     - unit
   * - hit queue, per bank (8)
     - feature cache bank
     - 4 x 523
     - 1 read, 1 write
     - queue
   * - MSHR line data, per bank (8)
     - feature cache bank
     - 8 x 512
     - 2 writes (one per port), 2 reads (fill and delivery, never in one
       cycle)
     - unit
   * - MSHR targets, per bank (8)
     - feature cache bank
     - 64 x 10
     - 1 read, 1 write
     - unit
   * - lane buffer, per lane (4)
     - feature cache core
     - 2 x 60
     - 1 read, 1 write
     - queue
   * - source buffer, per hit queue and fill delivery (16)
     - feature cache core
     - 2 x 523
     - 1 read, 1 write
     - queue
   * - reorder write queue, per bank (8)
     - feature cache core
     - 2 x 523
     - 1 read, 1 write
     - queue
   * - read slots
     - feature cache core
     - 8 x 59
     - 1 write per bank, 2 reads (one per port)
     - unit
   * - error bits, per bank (8)
     - neighbor reorder
     - 128 x 1
     - 1 read, 1 write
     - wrapper
   * - slot table, per slot bank (8)
     - neighbor reorder
     - 8 x 110
     - 1 read, 1 write
     - unit
   * - byte counts, per bank (8)
     - neighbor reorder
     - 128 x 7
     - 3 reads, 1 write
     - unit
   * - output buffer
     - neighbor reorder
     - 2 x 6,120 (8 entries)
     - 1 read, 1 write
     - unit
   * - input queue
     - unpack
     - 2 x 6,360 (8 pieces)
     - 1 read, 1 write
     - unit
   * - pair-sum delay
     - reduction core
     - 8 x 1,024
     - 1 write, 1 read 4 or 8 cycles later
     - unit
   * - quad-sum delay
     - reduction core
     - 4 x 512
     - 1 write, 1 read 4 cycles later
     - unit
   * - node-result queue
     - reduction core
     - 32 x 173
     - up to 9 writes, up to 4 reads
     - unit
   * - node queue
     - normalization
     - 8 x 174
     - up to 4 writes, up to 4 reads
     - unit
   * - job context copy
     - normalization
     - 4 x 613
     - every word written, every word read
     - unit
   * - factor queue
     - normalization
     - 32 x 68
     - 1 read, 1 write
     - queue
   * - burst queue
     - writeback
     - 8 x 92
     - 1 read, 1 write
     - queue
   * - write schedule
     - writeback
     - 8 x 8
     - 1 read, 1 write
     - queue
   * - response queue
     - writeback
     - 16 x 46
     - 1 read, 1 write
     - queue
   * - job end queue
     - writeback
     - 4 x 2
     - 1 read, 1 write
     - queue
   * - event counters
     - writeback
     - 30 x 64
     - 1 read, every counter stepped
     - unit
   * - Floyd set
     - neighbor sampler
     - 64 x 32
     - 2 writes, every word compared
     - unit
   * - line store tags
     - neighbor sampler
     - 128 x 42 (line address)
     - up to 2 writes, every word compared twice
     - unit
   * - miss queue, per allocation (2)
     - neighbor sampler
     - 32 x 49
     - 1 read, 1 write
     - queue
   * - beat output queue
     - neighbor sampler
     - 4 x 514
     - 1 read, 1 write
     - queue

The MSHR targets, the reorder byte counts and the slot table are smaller
than 1,000 bits per array, but take 5,120, 7,168 and 7,040 bits in all. The
cache valid bits (256 per bank), the pseudo-LRU state (32 x 7 per bank), the
MSHR line addresses (8 x 42 per bank) and the reorder valid bits (128 per
bank) are flops as well.

.. list-table:: Flop arrays of more than 4,096 bits, or at that size with several ports
   :header-rows: 1
   :widths: 28 72

   * - Array
     - Reason that it is not in a macro
   * - row-pointer window (8,192 bits)
     - Two 32-bit pointers and one whole line are read in the same cycle as a
       256-bit write, which no one-read, one-write macro gives.
   * - cache tags (8 x 1,088 bits per bank, 69,632 in all)
     - A fill writes the tag of one way while a lookup reads all eight, and
       the fakeram7 macros have no write mask, so each way is a one-port
       wrapper of its own (32 x 34), below the size up to which the wrappers
       keep flops. One array of all eight ways (32 x 272) would need a read
       of the set before every fill write. On macros a way alone would take
       two fakeram7_64x21, half used. The tags are 8,704 of the bank's 17,149
       flops (``make pnr-syn-feature_cache_bank``).
   * - MSHR line data (4,096 bits per bank, 32,768 in all)
     - Returns from both feature ports can reach one bank in the same cycle,
       for two different MSHRs, and are never stalled, so the array takes two
       writes per cycle, which no platform macro gives. Its reads alone would
       fit one port, because a fill is taken only while no delivery runs, so
       the fill and delivery reads never fall in one cycle. A bank's array is
       also exactly at the size up to which the wrappers keep flops, and the
       shallowest two-port macro is 32 words deep, four times its 8 lines.
       The line data is 4,096 of the bank's 17,149 flops
       (``make pnr-syn-feature_cache_bank``).
   * - reorder output buffer (12,240 bits)
     - Two retire beats of 6,120 bits, each written and read whole in one
       cycle. A wrapper would tile it over 134 fakeregfile_32x46 for a depth
       of two.
   * - unpack input queue (12,720 bits)
     - Two beats of 6,360 bits, written and read whole, as for the output
       buffer (139 fakeregfile_32x46). A piece that closes two chunks stays
       at the head and is read again for its tail.
   * - pair-sum delay (8,192 bits)
     - A shift register that takes 32 pair sums in every cycle and gives
       those of 4 or 8 cycles before, chosen in the same cycle. A one-read,
       one-write wrapper would tile its 8 words over 23 fakeregfile_32x46,
       four times its bits, and its read would have to be addressed a cycle
       before the delay is chosen.
   * - node-result queue (5,536 bits)
     - Takes up to 9 results and gives up to 4 in one cycle.
   * - sampler line store tags (5,376 bits)
     - The line addresses of the 128 entries are compared in parallel with
       two lookups in every cycle, beside the job tags, live bits and the
       other entry state. An associative store cannot be a one-read macro.

The sizes follow the build parameters. With a 32 KB cache a data bank is
64 x 512 (2 fakeram7_64x256) and a tag array 8 x 36 bits in flops. With 256
reorder entries a reorder bank is 32 deep, its data in 12 fakeregfile_32x46
and its metadata in 4. With one feature port and 192 reads outstanding the
reorder buffer has 512 entries, and a bank takes 8 fakeregfile_64x64 for data
and 8 fakeregfile_32x46 for metadata. At 256 reads outstanding the ID table
(256 x 12) and free list (256 x 8) stay in flops. The slot table has
``DEST_SLOTS / 8`` rows per bank.

Flow control
============

Every unit stream is valid/ready. Backpressure runs from writeback to the reorder
retire and stops there. Returns are never stalled, because the read managers take
an ID only after the destination is reserved, the reorder buffer accepts
port writes unconditionally, and gather allocates entries only within the
free count it keeps from ``retired_count``. The cache absorbs bank
contention in its bank queues and its reorder write queues. The
descriptor-port clients reserve their buffer space before each request, and
the next job's index streams wait for the current job's last request. A full
completion ring holds dispatch, never the pipeline. Gather issue takes beats
from the streamer and the sampler in job order, and the source whose job is
not at the head of the job-source queue is held. This cannot deadlock,
because the walker sends every item of a job before any item of a later
one, and the job's end reaches both sources.

On every AXI channel of the top, VALID and the payload must hold from the
cycle VALID rises until READY. ``abx_handshake_check`` checks this in every
simulation, for the channels the block drives and for those driven by the
interconnect and the memories, so a protocol fault of either side is
reported. It is compiled out of synthesis.

Budgets
=======

The figures below are recomputed from the sizes above at 400 MHz.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Figure
   * - feature bandwidth
     - 2 ports x 64 B = 128 B per cycle (51.2 GB/s), 64 BF16 lanes per cycle
   * - feature reads in flight
     - 2 x 192 = 384, so each port holds one beat per cycle up to a
       192-cycle round trip
   * - reorder entries
     - 2 x 384 = 768, rounded up to 1,024, so hits queued behind misses do
       not starve the ports
   * - MSHRs alone
     - 64 per 150-cycle round trip = 0.43 lines per cycle, which is why a
       miss without an MSHR becomes a non-allocating read
   * - accumulator loop
     - read 1 + add 4 + write 1 = 6 cycles, within the 8-cycle revisit
       distance that P and C guarantee
   * - accumulator words
     - at most 16 per node (C = 16 with P = 1, while C = 1 with P = 8 takes
       8), 64 in the pool
   * - use case 1
     - 128-element BF16 rows are 256 B, 4 lines per aligned row, so 1.8 lines
       per cycle is 0.45 edges and 0.9 chunks per cycle (C = 2). At a
       150-cycle round trip 270 reads are in flight (135 per port). Index stream 1.8 B
       per cycle. Run with bypass set, and measured with the cache on too
   * - use case 2
     - 16-element BF16 rows are 32 B, one line per edge. 3.5 of the 4 lookups
       per cycle that gather issues, 0.44 per bank. Retire 3.5 x 32 = 112 B
       of 128 B per cycle. With the max and min group filling, 4 rows per
       group and 0.875 groups per cycle. For sum, groups of one node only give
       a ceiling of 3.66 edges per cycle at Poisson degree 16, 3.37 at degree 8
       and 2.5 at degree 5. Edge beats that join nodes carry 4.0 edges on
       average at Poisson degree 16, where beats of one slot would carry 3.66
   * - use case 2, index side
     - 14 B per cycle of indices and 0.9 B of row pointers out of 32 B per
       cycle. At 150 cycles, 35 reads in flight of 64 and 33 lines of run-ahead
       of 64. The 64-line window covers round trips up to 292 cycles
   * - write port and short rows
     - one 64-byte line per cycle, so at most four 16-byte output rows
       (8 BF16 elements) or two 32-byte rows (8 FP32 or 16 BF16 elements)
       leave per cycle. Shared sum groups with blocks of two rows already hold
       four degree-1 nodes of 8-lane rows or two of 16-lane rows per group, at
       one group per cycle, and normalization takes four results per cycle, so
       one-row blocks or eight results per cycle would raise no rate
   * - weighted sum at 3.5 edges per cycle
     - 29 B per cycle on the descriptor port, 68 reads in flight at
       150 cycles, above the 64 available, so weighted jobs reach about
       3.3 edges per cycle there (no use case sets a target)
   * - use case 3
     - 128-element BF16 rows with port 1 disabled give at most one line, half
       a chunk, per cycle from memory. The tree counts busy when a half chunk
       enters, so 85% busy needs 0.85 lines per cycle from port 0 and the
       cache, 128 reads in flight at 150 cycles of the 192
   * - destination slots
     - a slot lives about one round trip plus the retire wait (about
       200 cycles on misses). Use case 1 at degree 16 needs 6 slots and use
       case 2 (hits, about 30 cycles) at degree 5 needs 21, of 64
   * - dispatch
     - one descriptor round trip plus about 16 cycles per job, under 1% of a
       job of 1,000 nodes at use case 1 rates
   * - job boundary, index streams
     - the next job's pointer lines are requested once at most 14 lines
       of the current job are left in the walker's window, which holds 208
       to 223 of its nodes by the position of its last pointer. Its range
       must then arrive one pointer round trip later and still lead the
       boundary by one index round trip, so the last 208 nodes must hold at
       least 2 x 150 x 2 = 600 edges at 2 edges per cycle (degree 2.9), or
       degree 5.0 at 3.5 edges per cycle. Lower degrees still stall at the
       boundary
   * - arithmetic stages
     - FP32 add 4, FP32 multiply 4, index x stride 3, at 1.1 ns per 32-bit
       add stage and 1.5 ns per 16 x 16 multiply
   * - pick rate
     - two per cycle from one Threefry block per cycle, while gather issue
       and the tree take up to four edges per cycle
   * - Threefry-2x32-20
     - 20 rounds of a 32-bit add, rotate and xor at one round per stage,
       with 6 key injections, 26 stages of latency and no effect on the
       rate
   * - Floyd set
     - up to 63 earlier offsets of 32 bits per node in flops, two compare
       ports, about 15 gate levels for the check at two picks per cycle
   * - scattered picks
     - each pick needs its own index line (and weight line), so 64
       descriptor-port reads in flight over a round trip of about 170 cycles
       bound the misses at about 0.38 lines per cycle
   * - sampling use case S1
     - GraphSAGE mean at fanout 10 without replacement on the R-MAT graph of
       average degree 16 needs 0.45 picks per cycle for 1.8 feature beats per
       cycle. At 0.18 to 0.34 index lines per pick this is 0.08 to 0.15 lines
       per cycle against the bound of 0.38
