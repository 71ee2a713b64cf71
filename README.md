# Abbeyleix-GNN

Abbeyleix-GNN is a graph neural network aggregation engine delivered as a
SystemVerilog IP block. It walks a CSR graph, optionally samples a fixed
number of neighbors per node on chip, gathers the feature rows of each
destination node's neighbors through two 512-bit AXI4 read ports and a 128 KB
feature cache, reduces them in a 64-lane tree and writes one output row per
node and one completion record per job. It runs on one clock, aimed at
400 MHz on ASAP7.

This is release 1.1, which adds on-chip neighbor sampling and SAMPLE jobs
to release 1.0 (interface version 1.1). The VERSION register reads
0x00010100, the value that `ABX_VERSION_VALUE` in `sw/include/abx_regs.h`
gives. doc/known_issues.rst lists the rate limits, checks not run and
targets not met of this release.

```
                 AXI4-Lite                          irq_o
                     |                                ^
              +------v--------------------------------+------+
              |            command processor                 |<-- descriptors (256-bit read,
              |  rings, dispatch, job contexts, errors       |    shared with the walker,
              +------+---------------------------------------+    the index streamer and
                     | jobs                                         the sampler)
              +------v------+   +-----------------+   +--------------+
              | CSR walker  |-->| index streamer  |-->| gather issue |
              | slots, hubs |   | tagged prefetch |   | rows->lines  |
              |             |   +-----------------+   |              |
              |             |   +-----------------+   |              |
              |             |-->| neighbor sampler|-->|              |
              |             |   | Threefry picks  |   |              |
              +-------------+   +-----------------+   +--+--------+--+
                                                         |        |
                                          bypass         |        | cached
                                       +-----------------+   +----v-----------+
                                       |                     | feature cache  |
                                  +----v------------+        | 8 banks, MSHRs |
                                  | feature read    |<-------+----------------+
                                  | managers 0, 1   |  fills       |
                                  +----+------------+              |
                                       | returns                   | hits, fills
                                  +----v---------------------------v-+
                                  |      neighbor reorder buffer     |
                                  +----+-----------------------------+
                                       | CSR order
            +--------+   +-------------v-+   +---------------+   +-----------+
 output <---| write- |<--| normalization |<--| reduction     |<--| unpack    |
 (512-bit)  | back   |   | and pack      |   | tree, pool    |   | lanes     |
            +--------+   +---------------+   +---------------+   +-----------+
```

## Features

Every feature of the specification is built and tested.

- Four descriptor rings with priority and rotation, doorbells, a completion
  ring, fence and invalidate flags, abort, the error record and the interrupt.
- Row-pointer walk with pointer checks and 16 pointer lines in flight,
  destination slots handed out as a ring, degree-0 runs sharing one slot, hubs split at a programmable threshold
  with the same bits as an unsplit run.
- Neighbor sampling with the descriptors of interface version 1.1: an
  extended descriptor takes two ring slots and adds a fanout of 1 to 64, a
  replacement flag and a 64-bit seed. The sampler draws each node's picks on
  chip with Threefry-2x32-20, with replacement or without (Floyd's
  algorithm), at up to two picks per cycle, reads their index and weight
  lines through its own line store and hands them on in pick order. Six
  counters give picks, Floyd replacements, pick-line lookups, hits, misses
  and merges.
- SAMPLE jobs (op 5), which write each node's picks as a row of K column
  indices padded with 0xFFFFFFFF, degree-0 nodes included, and read no
  feature. Gather issue sends the picks to writeback as list records in CSR
  order, beside the reorder buffer, and writeback writes them under the
  usual combining and burst rules.
- Column-index and weight streams with tagged sequential prefetch, a measured
  run-ahead distance and the prefetch accounting counters. Each job's edge
  range is sent as soon as its first and final row pointers arrive, so the
  next job's streams open before the current job ends, and edge beats carry
  the end of one node and the start of the next.
- A failed or aborted job's completion record waits for every row-pointer,
  index and weight read of the job.
- Gather issue with bounds checks, rows at any alignment from 1 to 1,024
  elements, and the port-1 enable drain, which also waits for cache reads
  presented to the giving port.
- Two 512-bit feature read managers with 192 reads outstanding each and a
  256-bit read manager for descriptors, pointers, indices and weights. Each
  read takes its ID and its reorder space before it is issued, so returns
  are never stalled.
- Feature cache: 8 banks, 8 ways, 64 MSHRs that merge duplicate lines,
  non-allocating reads, errored fills never installed, per-job bypass and
  invalidate.
- Reorder buffer of 1,024 entries retiring up to 8 entries and 128 bytes per
  cycle in CSR order.
- Sum, weighted sum, mean, max and min on FP32, BF16 and INT8 features in the
  specification's summation order, INT8 weights in 16-bit fixed point, INT32
  output or one exact rounding to FP32 or BF16 with the INT8 scale and the
  degree reciprocal; ReLU, canonical NaN and zero rows for degree 0.
- Max and min on short rows fill lane groups across nodes, with one pool word
  per group and one result per node. Sums, weighted sums and means of 8- and
  16-lane rows let small nodes share lane groups in aligned blocks of at
  least two rows, with the same bits as groups of their own.
- Normalization is sized to the write port and takes up to four short-row
  results of one half word per cycle, which leave as whole rows in shared
  output pieces when rows are 8 or 16 elements and packed back to back
  (mean too, for nodes of degree 1 to 8).
- Write combining into 64-byte lines and bursts cut by address, one
  completion record per job, and 64-bit event counters.
- Build parameters for 16 to 128 destination slots (64 by default), no
  cache or a 32 KB or 128 KB cache, 32 to 256 reads outstanding per feature
  port and one or two feature ports, each tested at its ends.
- Handshake checks on every AXI channel of the top, for the block's channels
  and the environment's, in every simulation.

Rate limits, weaknesses and checks not run are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Measured results

Each figure is taken over a 20,000-cycle window, unless its row says
otherwise, with a fixed 150-cycle memory latency, and is printed by the named
make target.

| Use case | Figure | Requirement | Make target |
|---|---|---|---|
| 1, feature read beats per cycle, BF16 rows of 128 elements, bypass | 2.000 | at least 1.8 | `make test-top_usecase_1_bypass` |
| 1, the same with the cache on, cold | 1.998 | at least 1.8 | `make test-top_usecase_1_cached` |
| 1, FP32 rows of 64 elements, bypass | 2.000 | at least 1.8 | `make test-top_perf` |
| 2, max pooling on 16-element BF16 rows, edges per cycle | 3.85 | at least 3.5 | `make test-top_usecase_2` |
| 2, the same on the 32 KB cache build | 3.85 | at least 3.5 | `make test-top_usecase_2_cache32` |
| 2 at Poisson degree 8 in jobs of 300 nodes, max pooling on 16-element BF16 rows over a 64 KB table read into the cache first, edges per cycle | 3.63 | at least 3.5 | `make test-top_usecase_2_degree_8` |
| 2 at degree 5, the same | 3.31 (missed) | at least 3.5 | `make test-top_usecase_2_degree_5` |
| sum and mean on 16-element BF16 rows at Poisson degree 8 and 16, edges per cycle (4,000-cycle window, reported) | 3.37 and 3.36, 3.68 and 3.79 | none | `make test-top_short_row_rates` |
| degree-1 nodes on 8-element FP32 rows, sum, mean and max, rows per cycle (6,000-cycle window, cached, reported) | 0.96, 0.96 and 0.74 | none | `make test-top_short_row_rates` |
| degree-1 nodes on 8-element FP32 rows, rows per cycle with every row missing and with every row hitting (reported) | 0.36 and 0.82 | none | `make test-top_node_rate` |
| 3, tree busy cycles with port 1 disabled, sum jobs of one R-MAT graph each (a, b, c = 0.57, 0.19, 0.19, 512 nodes, 1,500 edges), 128-element BF16 rows, bypassed | 94.8% | at least 85% | `make test-top_usecase_3` |
| 3, the same with cached jobs of 80 nodes drawn at random from one R-MAT graph (a, b, c = 0.57, 0.19, 0.19, 16,384 nodes, 262,144 edges), 128-element BF16 rows | 62.8% (missed) | at least 85% | `make test-top_usecase_3_cached` |
| 6, index demand stall cycles over back-to-back jobs | 0.77% | under 1% | `make test-top_usecase_6` |
| S1, GraphSAGE mean at fanout 10 without replacement on one R-MAT graph per job (a, b, c = 0.57, 0.19, 0.19, 512 nodes, 8,192 edges), 128-element BF16 rows, bypassed, feature read beats per cycle | 1.8953 (0.4772 picks per cycle) | at least 1.8 | `make test-top_sampling_s1` |
| S2, max pooling at fanout 20 with replacement on 16-element BF16 rows, edges per cycle | 1.9953 (1.9994 picks per cycle) | at least 1.8 | `make test-top_sampling_s2` |
| S3, hubs of degree 10,000 or more at fanout 25, picks per cycle (5,000-cycle window) | 0.4116 | at least 0.3556, 85% of 64 reads over the measured 153.0-cycle round trip | `make test-top_sampling_s3` |

Every figure of the table was printed by the runs of the clean `.ci/run`
of `d34e599`, on Verilator except those of
`make test-top_node_rate` and `make test-top_usecase_2_cache32`, which run
on the simulator. The rows of use case 3, S1 and use case 2 at degrees 8 and
5 gave the same figures on the RTL of `dcc8201`, and doc/known_issues.rst
gives the two missed targets with the figures of seeds 2 and 3. On the RTL before the last timing fixes the simulator's
runs of twenty of the Verilator-only targets (`SIM_ALL=1`) printed the same
figures and ended at the same simulated time. S1's rows are within the float64 bound
of SciPy on the sampled adjacency (worst 0.36 of the bound) and S2's equal
NumPy `maximum.reduceat` on the sampled lists. S4, SAMPLE jobs, runs in
`make test-top_sample_jobs`, `make test-top_sample_jobs_long` and
`make test-top_sample_jobs_empty`: every row, record and counter equals the
model and the independent sampler on the randomgen generator, in both
modes, at fanouts 1, 10 and 64 and degrees 0, 1, K-1, K, K+1 and 100,000,
and the rows of an aggregation job with the same seed equal a NumPy
aggregation over the listed neighbors. The chi-square test of S4 runs on
the sampler's own testbench (`make test-unit_sampler`).

Use cases 4 and 5 set no rate. Use case 4 runs in `make test-top_usecase_4`
on INT8 rows of 1,024, 100 and 24 elements over R-MAT graphs with self loops,
each edge weighted 1 / sqrt(d_i d_j) in FP32. Every row and record matches
the model bit for bit, the INT32 outputs equal the NumPy INT32 sums, and the
FP32 and BF16 outputs are within 0.5 ulp of the float64 value (requirement
1 ulp). INT8 weighted sums with random FP32 weights are also checked in
`make test-top_int8` and in the random mixes (`make test-top_random_mix`).
The errors of use case 5 (out-of-range
index, SLVERR on a gather, abort) run in `make test-top_errors`, which
checks the error record, the rows of the failed job, a job of another ring
and that no read is left outstanding. Reset under traffic on all four rings
runs in `make test-top_rings`.

Coverage of `rtl/` from the Verilator runs of the clean `.ci/run` of
`d34e599`: 98.9% of lines (6,253 of 6,325) and 97.8% of branches (1,915
of 1,958), and all 86 cover points and covergroup bins hit
(`make coverage`). The sampler's own files reach 384 of 387 lines and 148
of 148 branches.

## Synthesis

`make synth` synthesizes the default and the cache-less build at full size on
ASAP7 (RVT cells, slow corner) against a 2,500 ps clock and prints a summary
to `build/syn/BUILD/summary.txt`. The constraints and exceptions are
described in [doc/implementation.rst](doc/implementation.rst). The estimate
is the synthesis tool's layout estimate with a 5% derate. Both rows come
from one `make synth` run on the RTL of commit `5c3502d`, which built the two
side by side in 6.5 minutes. Both builds meet 400 MHz on the estimate and
with ideal clocks, with no failing endpoint. The default build's worst path
with ideal clocks runs from the reorder buffer's head selection to its
count, and the cache-less build's through the sampler's line lookup.

Runs of nearly the same RTL differ by some tens of ps. The run before the
last command processor fix missed with ideal clocks by 10.2 ps (default) on
a path from a ring's head slot through the dispatch decision to the
read-ahead pointer of a flushed ring, which the RTL now restarts off that
decision. Its cache-less build missed the estimate by 11 ps on the
sampler's line lookup address, a ripple adder that the run above builds
faster, whose margin doc/known_issues.rst gives.

| Build | WNS, estimate | Period reached | WNS, ideal clocks | TNS | Cells | Flops | Std-cell area | With macros |
|---|---|---|---|---|---|---|---|---|
| default | +107.0 ps | 2,500 ps (400 MHz) | +49.3 ps | 0 | 2,476,842 | 503,198 | 359,698 um2 | 460,486 um2 |
| nocache | +74.0 ps | 2,500 ps (400 MHz) | +3.1 ps | 0 | 1,825,757 | 338,245 | 262,691 um2 | 319,449 um2 |

Standard-cell area, flops and macros per unit of the default build, from the
summary of the same run. The read managers' row is the sum of the three
copies (descriptor port and two feature ports). The macro counts per unit
are those of release 1.0's run, and the 22 macros that the build gained (346
against 324) are given to the sampler.

| Unit | Std-cell area | Flops | Macros |
|---|---|---|---|
| feature cache | 97,010 um2 | 163,823 | 16 fakeram7_256x256 |
| reduction | 89,122 um2 | 108,853 | 64 fakeregfile_64x64 |
| normalization | 68,168 um2 | 82,823 | 27 fakeregfile_32x46 |
| unpack | 26,009 um2 | 26,716 | none |
| neighbor reorder | 21,465 um2 | 29,403 | 64 fakeregfile_128x64, 128 fakeregfile_32x46 |
| neighbor sampler | 16,104 um2 | 22,202 | 20 fakeregfile_128x64, 2 fakeregfile_64x64 |
| writeback | 9,890 um2 | 16,106 | 9 fakeregfile_64x64 |
| command processor | 8,597 um2 | 15,453 | none |
| CSR walker | 7,001 um2 | 11,545 | none |
| gather issue | 6,485 um2 | 9,996 | none |
| AXI read managers (3) | 5,584 um2 | 10,229 | none |
| index streamer | 4,218 um2 | 6,047 | 16 fakeregfile_64x64 |
| top-level glue | 45 um2 | 2 | none |

## Place and route

`make pnr` lays out every unit of the default build one by one at full size:
each is synthesized on its own, taken through the stock OpenROAD flow scripts
on ASAP7 by the router at the WC and BC corners with its SRAM macros, and its
routed netlist is proved equal to its RTL by the equivalence checker.
`make pnr-UNIT` runs one unit and `make pnr-report` prints the table below
from the runs already made. Units, settings, port budgets and pass criteria
are in [doc/implementation.rst](doc/implementation.rst). Every port is timed
from the clock's arrival at one of the unit's own flops. A unit's outputs
are held 40 ps after its own clock and its inputs are taken to change no
sooner than 20 ps after it, which leaves 20 ps for skew between the clock
trees of neighbouring units. The top is not laid out whole, so that skew
allowance is not checked.

Each row below comes from one `make pnr-UNIT` run under these constraints.
The last column names the main commit whose RTL of the unit was laid out.
Between `dcc8201` and `5c3502d` only the RTL of `cmd`, `gather_issue`, the
two read managers and `writeback` changed, and after `1104834` only that of
`cmd`, so every row is of the RTL of `5c3502d`. The `cmd` row was run again
on `5c3502d`, alone beside a netlist run, on 2 threads. The runs were made two at a time on 4 threads each, on a machine
shared with simulations and syntheses. Slacks are in ps. Every row passes
every criterion, each at its first run.

| Unit | Cells | Hold buffers | Area with macros | WC setup / hold | BC setup / hold | DRC | Unrouted | Equivalence | RTL |
|---|---|---|---|---|---|---|---|---|---|
| `cmd` | 65,133 | 764 (1.2%) | 9,327 um2 | 398.3 / 0.9 | 729.9 / 8.2 | 0 | 0 | proved | `5c3502d` |
| `csr_walker` | 57,067 | 210 (0.4%) | 7,939 um2 | 392.9 / 28.8 | 651.0 / 18.0 | 0 | 0 | proved | `dcc8201` |
| `index_streamer` | 33,604 | 165 (0.5%) | 8,446 um2 | 231.3 / 24.7 | 591.9 / 19.8 | 0 | 0 | proved | `dcc8201` |
| `sampler` | 125,978 | 2,207 (1.8%) | 23,512 um2 | 187.5 / 14.3 | 646.3 / 12.6 | 0 | 0 | proved | `dcc8201` |
| `gather_issue` | 45,367 | 395 (0.9%) | 6,976 um2 | 104.8 / 10.4 | 633.5 / 11.1 | 0 | 0 | proved | `1104834` |
| `rd_mgr_desc` | 7,991 | 85 (1.1%) | 1,028 um2 | 460.8 / 27.5 | 690.2 / 10.4 | 0 | 0 | proved | `1104834` |
| `rd_mgr_feat` | 19,694 | 217 (1.1%) | 2,645 um2 | 498.0 / 3.8 | 751.1 / 7.9 | 0 | 0 | proved | `1104834` |
| `feature_cache_bank` | 76,662 | 874 (1.1%) | 16,326 um2 | 328.5 / 35.8 | 618.0 / 15.5 | 0 | 0 | proved | `dcc8201` |
| `feature_cache_core` | 178,985 | 11,507 (6.4%) | 22,099 um2 | 133.3 / 3.8 | 523.5 / 2.6 | 0 | 0 | proved | `dcc8201` |
| `neighbor_reorder` | 238,233 | 8,653 (3.6%) | 57,303 um2 | 192.1 / 24.8 | 534.5 / 17.5 | 0 | 0 | proved | `dcc8201` |
| `unpack` | 242,660 | 8,819 (3.6%) | 29,280 um2 | 473.5 / 22.0 | 714.0 / 10.6 | 0 | 0 | proved | `dcc8201` |
| `reduce_tree` | 415,229 | 2,775 (0.7%) | 53,073 um2 | 223.9 / 28.1 | 542.4 / 14.3 | 0 | 0 | proved | `dcc8201` |
| `reduce_core` | 411,571 | 72,021 (17.5%) | 65,286 um2 | 231.7 / 14.2 | 558.6 / 18.1 | 0 | 0 | proved | `dcc8201` |
| `norm_pack` | 541,052 | 12,834 (2.4%) | 76,359 um2 | 336.3 / 16.8 | 622.8 / 9.6 | 0 | 0 | proved | `dcc8201` |
| `writeback` | 76,020 | 916 (1.2%) | 12,858 um2 | 211.1 / 13.7 | 579.2 / 12.7 | 0 | 0 | proved | `1104834` |

A whole `make pnr-UNIT` run, synthesis and equivalence included, took from
45 s (`rd_mgr_desc`) to 10 minutes (`norm_pack`), and its largest process
peaked at 10.3 GiB (`norm_pack`).

The cache core repairs hold to a 10 ps margin, because detailed routing
takes a few picoseconds of hold slack from its input paths after the last
hold repair. The reduction core's ports do not fit a die at 45% utilization,
so it is laid out at 40%, and it repairs hold to a 50 ps margin, which brings
its hold buffers to 72,021. Without a margin it missed hold by 14.0 ps at WC on
148 endpoints, all on input paths from the reduction tree (see
doc/known_issues.rst). The sampler takes the reorder's macro pin access and
halo, because with the common settings the router left 1,394 violations at
the pins of its register-file macros.

`make pnr-cells`, against the synthesis of `5c3502d` (`make synth`) and the
units synthesized alone in the runs of the table, found the units' cells over
every copy at 2,536,865, 2.4% above the top's 2,476,842 and within the 10%
allowed. The largest differences are in the reduction (+35,456) and
normalization (+24,821).

## Netlist checks

`make netlist` synthesizes the default build if its netlist is out of date and
runs it in the simulator with the platform's cell models, every flop starting
unknown. The reset check requires every valid, ready and interrupt output of
the top to be known and idle out of reset. The register reset values follow
(VERSION reads 0x00010100), and then two jobs checked against the model, an
FP32 sum over 33 nodes (`test_node_first_offset`, 537 cycles on the RTL) and
a sampled FP32 sum over six nodes at fanout 4 (`test_sampled_short_job`,
508 cycles on the RTL). Both jobs read their features around the cache.

Both builds were run one at a time on the netlists of `make synth` of
`5c3502d`. The default build's run shared the machine with the command
processor's layout (2 threads, 1.1 GiB) for about 3 minutes near its start, and the
cache-less run had nothing else heavy beside it.
`make netlist` ran the default build and `make netlist NETLIST_BUILD=nocache`
the cache-less one. Wall time covers the whole run, compile included, and
memory is the peak resident size of the run.

| Build | Cells | Reset check | Register values | `test_node_first_offset` | `test_sampled_short_job` | Wall time | Peak memory |
|---|---|---|---|---|---|---|---|
| default | 2,476,842 | pass | pass | pass | pass | 903 s | 16.4 GiB |
| nocache | 1,825,757 | pass | pass | pass | pass | 551 s | 17.1 GiB |

The four tests take 1,200 cycles, so the default netlist ran at about 1.3
cycles a second over the whole run and the cache-less one at about 2.2.

## Checks not run

The following were not run on this release, each for the reason given in
[doc/known_issues.rst](doc/known_issues.rst):

- a proof of the sampler's pick order with its built 256-entry pick queue
  in place (the order is proved with a 4-entry queue and the built queue
  on its own, and the simulation checker covers the two together);
- the top-level tests other than the four of `make netlist` on a netlist,
  because a netlist simulates at about 1.5 to 2.1 cycles a second, and any
  netlist run that passes features through the cache;
- a 100,000-edge hub on 1,024-element rows, which would take 1.6 million
  cycles in the reduction tree (a 1,100-edge hub on such rows and a
  100,000-edge hub on 8-element rows are run instead);
- use case 4 against the FP32 GCN weights themselves, because the
  specification rounds every weight of an INT8 weighted sum to 16-bit fixed
  point (the 1 ulp is checked against the value with the rounded weights,
  and the FP32 weights only bound that rounding);
- the prefetch counters P, A, alpha, B, beta, D and delta against the
  model, because the specification makes them timing counts (they are
  checked through its identities);
- the parameter ends on Verilator, which run on the simulator only;
- the simulator runs of the twenty-three long runs of the default build in
  CI, which makes them on Verilator alone (`make test-sim-extra` makes them,
  and all twenty-three passed on both simulators with the same figures on the
  release RTL);
- proofs of the reorder buffer and the cache bank beyond their bounded
  depths, and the cover search of `make formal-cover`, which was stopped
  unfinished.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one module per file, the package `abx_pkg`, file lists (`abx_top.f`, `abx_prim.f`, `abx_macros_sim.f`), `builds.mk` and the lint waivers |
| `rtl/prim/` | RAM wrappers and their shape package, FIFO, reset synchronizer, handshake checker, assertion macros |
| `rtl/macros/` | simulation models of the ASAP7 fakeram7 and fakeregfile macros, and their port-only declarations for synthesis |
| `dv/` | the reference model (`dv/model`), the top-level testbench (`dv/tb`) and tests (`dv/tests`), unit tests (`dv/unit`), the formal harnesses (`dv/formal`), the coverage report and exclusions (`dv/coverage`), the protocol models (`dv/protocol`) and the mutation table (`dv/mutants`) |
| `doc/` | interface specification, architecture, implementation, design review, verification plan, protocol models, known issues |
| `syn/` | synthesis constraints, settings and the report summary script |
| `pnr/` | layout configuration, constraints, final-report script and the report reader |
| `sw/include/abx_regs.h` | register and memory-format header |
| `tools/` | everything specific to the team's simulator, synthesis tool, router and equivalence checker; see [tools/README.rst](tools/README.rst) |

## Building and testing

The test command is `make ci`, which runs its steps side by side, prints each
step's result, wall time and processor time, and fails if any step fails:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build (`rtl/builds.mk`), waivers in `rtl/lint_waivers.vlt` and the Makefile, each with its reason |
| `make elab` | the synthesis tool's lint of the whole design: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the read manager (unbounded, 8 IDs, at two clients and at the descriptor port's five) and of the sampler's picks without replacement, its pick order and its pick queue (all unbounded, the pick order with aborts), and bounded proofs of the reorder buffer and the cache bank, described in doc/verification.rst; `make formal-cover`, outside CI, searches for the cycle at which each bounded harness wraps and the sampler's tracked pick leaves |
| `make mutants` | the mutation table: every row must be killed by its test, proved equivalent by eqy, waived (at most two) or recorded as unproved and listed in the known issues; in `make ci` it takes the proofs from the table and makes the unmutated runs of its tests for the test step |
| `make test` | every cocotb test of `dv/tests*.mk` on the simulators its entry names, and the model's pytest suite, closing with a `N passed, N failed` line; tests listed in `dv/known_failures.txt` are reported apart while they fail with their listed message |
| `make coverage` | line, branch and cover point hits of the Verilator runs of `make test`, merged and printed per file of `rtl/`; exclusions and their reasons in `dv/coverage/exclusions.txt` |
| `make coverage-target` | fails unless lines and branches of `rtl/` reach 90% and every cover point is hit |

A run in `dv/tests*.mk` may name the assertions that it must fire.
`unit_rd_mgr_stray_return` passes on both simulators only if the read
manager's ReturnWasOutstanding and AnswerToReserved fire and no other HDL
error is logged.

`make test-NAME` runs one entry, and `SIM=verilator` (or the simulator named
in `tools/tools.mk`) limits it to one simulator. Most entries of the default
build run on both simulators, and those of the other builds on the simulator
alone. Twenty-six long runs of the default build (use cases 1 to 4 and 6,
use case 3 with cached jobs, use case 2 at degrees 5 and 8,
`top_perf`, `top_max_pooling_low_degrees`, the sampling rates S1 to S3, the
short-row rates, `top_review_rmat_cold`,
`top_review_next_stream`, `top_review_partial_row`, `top_random_mix_four` and
the SAMPLE job runs `top_sample_jobs_long` and `top_sample_jobs_empty`) run
on Verilator alone, to save processor time in CI. `SIM_ALL=1` adds their
simulator runs, `SIM=` with the simulator's name runs them there alone, and
`make test-sim-extra` makes the simulator runs of all of them. The longest
entries are split into runs `NAME_part1` and on, each taking some of the
entry's tests, which `make test-NAME` runs together and `make test-NAME_part1` alone.
`make mutants`, also part of `make ci`, applies the deliberate test bugs of
`dv/mutants/mutants.csv` to copies and runs their tests. `make model` runs the
protocol models (outside CI; needs the Debian package rumur).

`.ci/run` installs what the flow needs (Debian packages through apt, Python
packages pinned in `dv/requirements.txt` into `build/venv`) and runs
`make ci`. The simulators, linters, SymbiYosys and the synthesis tool come
with the machine. It stops at once where less than 3 GB of disk is free
for `build/`, and it deletes each Verilator build's precompiled headers and
objects once the build is linked (`VERILATOR_PRUNE=1`), because they
otherwise take about 4 GB in a run.

A clean `.ci/run` of `d34e599` with an empty HOME, on 8 cores, passed every
step in 19 min 5 s with 8,614 s of processor time (4,643 s in 133 runs on
the simulator, 1,766 s in 112 Verilator runs and 1,262 s in 36 Verilator
builds): 1,894 tests and checks passed, one was skipped (the cache test of
the ring rules on the cache-less build) and the two known failures failed
with their listed messages. Nothing else heavy shared the machine, and the
size of `build/` was not measured in that run. Earlier runs varied with the
machine's speed, as the table shows.

| Run | Wall time | Processor time | Of it on the simulator |
|---|---|---|---|
| release 1.0, idle machine | 15 min 55 s | 7,341 s | 4,874 s in 126 runs |
| release 1.0, machine loaded with other work | 46 min 36 s | 20,583 s | 14,046 s in 126 runs |
| SAMPLE jobs, before the move to Verilator | 51 min 47 s | 23,438 s | 16,274 s in 151 runs |
| release 1.1, before the last tests and assertions | 19 min 43 s | 7,864 s | 4,110 s in 128 runs |
| release 1.1 | 24 min 48 s | 8,433 s | 4,582 s in 128 runs |
| release 1.1 with its repairs | 19 min 5 s | 8,614 s | 4,643 s in 133 runs |

CI is bound by processor time, which it records for every step, run and
build, and doc/verification.rst gives the processor time of its longest
jobs.
`make synth`, `make pnr`, `make netlist` and `make model` run outside CI.
