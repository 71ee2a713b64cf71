=====================================
Abbeyleix-GNN Interface Specification
=====================================

Abbeyleix-GNN aggregates neighbor feature rows over a graph held in CSR form.
Software places 64-byte job descriptors in up to four descriptor rings and
rings a doorbell. For every destination node of a job the engine reads the
node's column indices, gathers the named rows from a feature table, reduces
them element by element (sum, weighted sum, mean, max or min), normalizes the
result and writes one output row. When a job has finished, a 64-byte
completion record is written to a completion ring and an interrupt can be
raised.

A job can instead aggregate every node over a sample of at most K of its
edges, which the engine draws from a seeded counter-based generator, or
write each node's sample itself as a row of column indices (see Neighbor
sampling). This document specifies interface version 1.1, which adds
neighbor sampling to version 1.0. Sampling is requested in a descriptor
extension, and a descriptor without one behaves as in version 1.0.

The block has one AXI4-Lite register port, one 256-bit AXI4 read manager for
descriptors, row pointers, column indices and edge weights, two 512-bit AXI4
read managers for feature lines, one 512-bit AXI4 write manager for output
rows and completion records, and one level interrupt. It runs on one clock.

All memory is little-endian. Word k of a structure is at byte offset 4k, and
addresses are 48 bits wide. A line is 64 bytes on a 64-byte boundary.


Clock and reset
===============

``clk_i`` is the only clock. ``rst_ni`` is an active-low reset that is
asserted asynchronously and released through a two-flop synchronizer inside
the block.

While ``rst_ni`` is low, and until the synchronized release, every valid and
ready output of the block is low, so no port accepts or offers a transfer.
Number the rising edges of ``clk_i`` at which ``rst_ni`` is sampled high
after a reset as 1, 2, 3 and so on. No transfer takes place on any port at
edges 1 and 2. From edge 3 the block operates normally. A manager may present
a transfer from edge 1 (an access in the first cycle after reset), and it is
held by the low ready until the block accepts it. It then completes normally
and sees the reset state.

A reset returns every register and all control state to the reset values
given below, clears all counters, forgets every job, every descriptor in
flight and every outstanding AXI transfer, and empties the feature cache
(all tags invalid). Array contents are not reset and nothing depends on them
before they are written. Descriptors and completion records in memory are
untouched, and RING_HEAD, RING_TAIL, CPL_PROD and CPL_CONS restart at 0.

The block has one clock domain and one reset. AXI requires the interconnect
and the memories to be reset with the block whenever a transfer is
outstanding. A reset of the block alone is allowed only while STATUS.idle is
1 and no register access is pending, because a response that arrives after
the reset for a request made before it would be taken for a new one. While
STATUS.idle is 1 the block has no read or write outstanding on any manager
port.


Ports
=====

Build parameters
----------------

.. list-table::
   :header-rows: 1
   :widths: 25 12 18 45

   * - Parameter
     - Default
     - Legal values
     - Meaning
   * - ``DEST_SLOTS``
     - 64
     - 16 to 128
     - destination slots (nodes or segments in flight between the CSR walker
       and retire)
   * - ``CACHE_KB``
     - 128
     - 0, 32, 128
     - feature cache size in KB, 0 for no cache
   * - ``FEAT_OUTSTANDING``
     - 192
     - 32 to 256
     - reads outstanding on each feature port
   * - ``FEAT_PORTS``
     - 2
     - 1, 2
     - feature read managers built

No parameter changes any result. They change only timing and the counts that
this specification marks as timing-dependent.

Clock, reset and interrupt
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 60

   * - Signal
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - reset, active low, asynchronous assert
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any bit of IRQ_STATUS & IRQ_ENABLE is set

``irq_o`` is registered. It changes at the rising edge after the one at
which IRQ_STATUS & IRQ_ENABLE changes, whether by an event or by a register
write (see Register port).

Register port (AXI4-Lite subordinate)
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 8 8 59

   * - Signal
     - Dir
     - Width
     - Function
   * - ``s_axil_awaddr_i``
     - in
     - 12
     - write address (byte offset)
   * - ``s_axil_awprot_i``
     - in
     - 3
     - ignored
   * - ``s_axil_awvalid_i``, ``s_axil_awready_o``
     - in, out
     - 1, 1
     - write address handshake
   * - ``s_axil_wdata_i``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb_i``
     - in
     - 4
     - byte strobes
   * - ``s_axil_wvalid_i``, ``s_axil_wready_o``
     - in, out
     - 1, 1
     - write data handshake
   * - ``s_axil_bresp_o``
     - out
     - 2
     - write response, always OKAY
   * - ``s_axil_bvalid_o``, ``s_axil_bready_i``
     - out, in
     - 1, 1
     - write response handshake
   * - ``s_axil_araddr_i``
     - in
     - 12
     - read address (byte offset)
   * - ``s_axil_arprot_i``
     - in
     - 3
     - ignored
   * - ``s_axil_arvalid_i``, ``s_axil_arready_o``
     - in, out
     - 1, 1
     - read address handshake
   * - ``s_axil_rdata_o``
     - out
     - 32
     - read data
   * - ``s_axil_rresp_o``
     - out
     - 2
     - read response, always OKAY
   * - ``s_axil_rvalid_o``, ``s_axil_rready_i``
     - out, in
     - 1, 1
     - read data handshake

Descriptor read manager (AXI4, 256-bit)
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Signal
     - Dir
     - Width
     - Function
   * - ``m_axi_desc_arid_o``
     - out
     - 6
     - read ID
   * - ``m_axi_desc_araddr_o``
     - out
     - 48
     - line address, bits 5:0 zero
   * - ``m_axi_desc_arlen_o``
     - out
     - 8
     - always 1 (two beats)
   * - ``m_axi_desc_arsize_o``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``m_axi_desc_arburst_o``
     - out
     - 2
     - always 1 (INCR)
   * - ``m_axi_desc_arlock_o``
     - out
     - 1
     - always 0
   * - ``m_axi_desc_arcache_o``
     - out
     - 4
     - always 4'b0011
   * - ``m_axi_desc_arprot_o``
     - out
     - 3
     - always 3'b000
   * - ``m_axi_desc_arqos_o``
     - out
     - 4
     - always 0
   * - ``m_axi_desc_arvalid_o``, ``m_axi_desc_arready_i``
     - out, in
     - 1, 1
     - read address handshake
   * - ``m_axi_desc_rid_i``
     - in
     - 6
     - read ID
   * - ``m_axi_desc_rdata_i``
     - in
     - 256
     - read data
   * - ``m_axi_desc_rresp_i``
     - in
     - 2
     - read response
   * - ``m_axi_desc_rlast_i``
     - in
     - 1
     - last beat
   * - ``m_axi_desc_rvalid_i``, ``m_axi_desc_rready_o``
     - in, out
     - 1, 1
     - read data handshake

Feature read managers 0 and 1 (AXI4, 512-bit)
---------------------------------------------

Both ports have the same signals, named ``m_axi_feat0_*`` and
``m_axi_feat1_*``. With ``FEAT_PORTS`` = 1, port 1 is present but every
output of it is held at 0.

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Signal
     - Dir
     - Width
     - Function
   * - ``m_axi_featN_arid_o``
     - out
     - 8
     - read ID, below ``FEAT_OUTSTANDING``
   * - ``m_axi_featN_araddr_o``
     - out
     - 48
     - line address, bits 5:0 zero
   * - ``m_axi_featN_arlen_o``
     - out
     - 8
     - always 0 (one beat)
   * - ``m_axi_featN_arsize_o``
     - out
     - 3
     - always 6 (64 bytes)
   * - ``m_axi_featN_arburst_o``
     - out
     - 2
     - always 1 (INCR)
   * - ``m_axi_featN_arlock_o``
     - out
     - 1
     - always 0
   * - ``m_axi_featN_arcache_o``
     - out
     - 4
     - always 4'b0011
   * - ``m_axi_featN_arprot_o``
     - out
     - 3
     - always 3'b000
   * - ``m_axi_featN_arqos_o``
     - out
     - 4
     - always 0
   * - ``m_axi_featN_arvalid_o``, ``m_axi_featN_arready_i``
     - out, in
     - 1, 1
     - read address handshake
   * - ``m_axi_featN_rid_i``
     - in
     - 8
     - read ID
   * - ``m_axi_featN_rdata_i``
     - in
     - 512
     - read data
   * - ``m_axi_featN_rresp_i``
     - in
     - 2
     - read response
   * - ``m_axi_featN_rlast_i``
     - in
     - 1
     - last beat, always expected high
   * - ``m_axi_featN_rvalid_i``, ``m_axi_featN_rready_o``
     - in, out
     - 1, 1
     - read data handshake

Output write manager (AXI4, 512-bit)
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Signal
     - Dir
     - Width
     - Function
   * - ``m_axi_out_awid_o``
     - out
     - 4
     - always 0
   * - ``m_axi_out_awaddr_o``
     - out
     - 48
     - burst start address, bits 5:0 zero
   * - ``m_axi_out_awlen_o``
     - out
     - 8
     - beats minus one, 0 to 15
   * - ``m_axi_out_awsize_o``
     - out
     - 3
     - always 6 (64 bytes)
   * - ``m_axi_out_awburst_o``
     - out
     - 2
     - always 1 (INCR)
   * - ``m_axi_out_awlock_o``
     - out
     - 1
     - always 0
   * - ``m_axi_out_awcache_o``
     - out
     - 4
     - always 4'b0011
   * - ``m_axi_out_awprot_o``
     - out
     - 3
     - always 3'b000
   * - ``m_axi_out_awqos_o``
     - out
     - 4
     - always 0
   * - ``m_axi_out_awvalid_o``, ``m_axi_out_awready_i``
     - out, in
     - 1, 1
     - write address handshake
   * - ``m_axi_out_wdata_o``
     - out
     - 512
     - write data
   * - ``m_axi_out_wstrb_o``
     - out
     - 64
     - byte strobes
   * - ``m_axi_out_wlast_o``
     - out
     - 1
     - last beat of a burst
   * - ``m_axi_out_wvalid_o``, ``m_axi_out_wready_i``
     - out, in
     - 1, 1
     - write data handshake
   * - ``m_axi_out_bid_i``
     - in
     - 4
     - response ID
   * - ``m_axi_out_bresp_i``
     - in
     - 2
     - write response
   * - ``m_axi_out_bvalid_i``, ``m_axi_out_bready_o``
     - in, out
     - 1, 1
     - write response handshake


Use of the AXI ports
====================

Rules common to the managers
----------------------------

From edge 4 after a reset, every RREADY and BREADY output is high in every
cycle. Space for a returning beat is reserved before its request is issued, so
the block never applies backpressure to R or B. A response other than OKAY
(SLVERR, DECERR, and EXOKAY, which is never expected because ARLOCK and AWLOCK
are 0) is treated as an error. Every outstanding read uses an ID that no other
outstanding read of the same port uses, so read data may return in any order
across requests. The beats of one request must return in order with RLAST on
the last one. The block never issues a transfer that crosses a 4 KB boundary.

Every read that the block issues returns exactly once and is consumed,
including reads of jobs that fail or are aborted. A job's completion record
is written only after every read of the job has returned.

Descriptor port
---------------

The descriptor port carries five kinds of read, each of one 64-byte line as
two 32-byte beats (ARLEN 1, ARSIZE 5):

- descriptors and descriptor extensions, at RING_BASE + 64 * index;
- row-pointer lines, holding ``rowptr[n]`` at rowptr_base + 4n;
- column-index lines of unsampled jobs, holding ``col[e]`` at col_base + 4e;
- weight lines of unsampled jobs, holding ``weight[e]`` at weight_base + 4e
  (weighted sum only);
- pick lines, the column-index and weight lines of sampled jobs, read for
  the picks of their nodes (see Neighbor sampling).

Beat 0 carries bytes 0 to 31 of the line and beat 1 bytes 32 to 63. At most
64 reads are outstanding. Because whole lines are read, the block may read up
to 60 bytes before the start or after the end of an array, within the line
that holds the array's first or last element. Memory must answer such reads.

For a job that completes with status OK, the descriptor port carries exactly
one read of each ring slot of its descriptor (two for an extended
descriptor), one read of each line holding any of
``rowptr[node_first]`` to ``rowptr[node_first + node_count]``, one read of
each line holding any ``col[e]`` of the job's edges and, for a weighted sum,
one read of each line holding any ``weight[e]``. Lines of two jobs are never
shared, so a line used by two jobs is read once for each. The line holding
the final pointer ``rowptr[node_first + node_count]`` is read before any
other row-pointer line of the job. A job with node_count 0 reads nothing but
its ring slots.

A sampled job that completes with status OK reads its two slots and its
row-pointer lines by the same rule. Its index and weight lines are pick
lines. Every line holding ``col[b + p_i]`` of a pick, and for a weighted sum
every line holding ``weight[b + p_i]``, is read at least once, and no other
index or weight line is read. A pick line can be read more than once in a
job, and how often depends on timing. The number of pick-line reads equals
the growth of PICK_MISS (see Pick accounting).

The index streamer reads column-index and weight lines in increasing address
order within each stream, ahead of use (see Index stream accounting). The next job's index
and weight streams may allocate buffer lines, and so issue reads, only after
the read of the current job's last line in the same stream has been issued.
The streams of a sampled job are empty. Pick lines are read as the picks
need them, in no particular address order, and the pick-line reads of one
job can be interleaved with reads of other jobs.

Feature ports
-------------

Every feature read is one 64-byte line (ARLEN 0, ARSIZE 6) inside the feature
table of its job. Port p has at most ``FEAT_OUTSTANDING`` reads outstanding.

A feature row of an edge with column index ``i`` occupies the bytes
``[a, a + row_bytes)`` with ``a = feat_base + i * feat_stride``. It is read as
one line request per 64-byte line that it overlaps. For a job with the cache
bypass flag set, or any job when ``CACHE_KB`` is 0, each line request is one
read, so two edges on the same line read it twice. For a cached job a line
request is looked up in the feature cache and read only on a miss (see
Concurrent requests).

Reads that do not fill the cache are spread over the ports by their reorder
entry number (even to port 0, odd to port 1), and cache fills of cache bank b
go to port b mod 2. Tests must not depend on which port carries a given
read. They may depend on these rules:

- no read is issued on port 1 while STATUS.port1_active is 0;
- port 1 issues nothing when ``FEAT_PORTS`` is 1;
- every read stays inside the job's feature table.

Port-1 enable
~~~~~~~~~~~~~

CTRL.port1_enable requests the use of port 1 and STATUS.port1_active shows
the setting in force. A change takes effect at a drain point. After a write
that clears port1_enable, reads that would go to port 1 are held until port 1
has no read outstanding, then they and every later read go to port 0, and
STATUS.port1_active falls. After a write that sets it, reads that would move
to port 1 are held until port 0 has no read outstanding, then port 1 is used
again and STATUS.port1_active rises. Reads that do not change port continue
meanwhile. A write that restores the setting in force before the drain point cancels
the change. Results never depend on the setting. With ``FEAT_PORTS`` = 1
the bit reads 0 and writes to it are ignored.

A read that the block has committed to port 1 before the first cycle in
which BVALID of a write clearing port1_enable is high is still issued on
port 1. These are at most 4 reads of bypassed jobs waiting for the port, at
most 2 reads accepted by the port and not yet transferred on AR, and at most
one cache fill or non-allocating read per cache bank that was already
presented to the port. From the first cycle in which BVALID of that write is
high until STATUS.port1_active reads 0, port 1 therefore completes at most
14 AR transfers, or 6 when ``CACHE_KB`` is 0, and no AR transfer after
that. Once ARVALID is high on a feature port, the
request and its ID stay on that port until ARREADY, whatever happens to the
setting meanwhile.

Output port
-----------

All writes use AWID 0 and AWSIZE 6, so the interconnect keeps them in order
and returns their responses in order. The W beats of a burst are presented no
earlier than the cycle of its AW. At most 16 bursts are outstanding.

Output row n of a job (n is the absolute node number) is written at
``out_base + n * out_stride`` and holds ``R * out_elem`` bytes. Bytes of one
job that fall in the same line are combined into one beat, whose strobes
mark exactly the bytes of rows in it. The lines that a job writes, in
increasing address order, are cut into INCR bursts greedily. A burst is
extended by the next line only if that line is the next consecutive line, is
in the same 4 KB page and the burst has fewer than 16 beats. A burst never
holds lines of two jobs. Burst boundaries therefore depend only on addresses
and job boundaries, never on timing. A burst starts in the cycle in which
its AWVALID is first raised. An AW already presented stays presented until
it is accepted, as AXI requires.

Rows off the line grid
~~~~~~~~~~~~~~~~~~~~~~

Neither out_base nor out_stride has to be a multiple of 64, so a row can
start and end anywhere in a line. Row n starts at byte
``o = (out_base + n * out_stride) mod 64`` of its first line and covers
``ceil((o + out_row_bytes) / 64)`` lines. Each of its bytes is written once,
in the beat of its own line at the lane given by address bits 5:0. A line
that holds the end of one row and the start of the next, or several rows, is
written in one beat with strobes on the bytes of all of them, so the job
writes each line at most once and no row byte twice. Bytes between rows
(where out_stride is above out_row_bytes), below the first row and above the
last row are never strobed. A line in which the job has no row byte is not
written, which cuts the burst there. Because bursts are cut by address
alone, a burst boundary (16 beats or a 4 KB page) can fall inside a row.

The table shows a BF16 job with R = 64 (128-byte rows), out_stride 130 and
row 0 starting 2 bytes into a 4 KB page. Lines are numbered from the start
of the page.

.. list-table::
   :header-rows: 1
   :widths: 10 22 14 54

   * - Row
     - Bytes
     - Lines
     - Strobes in its first and last line
   * - 0
     - 2 to 129
     - 0 to 2
     - bytes 2 to 63 of line 0, bytes 0 and 1 of line 2
   * - 1
     - 132 to 259
     - 2 to 4
     - bytes 4 to 63 of line 2, bytes 0 to 3 of line 4
   * - 7
     - 912 to 1,039
     - 14 to 16
     - bytes 16 to 63 of line 14, bytes 0 to 15 of line 16
   * - 30
     - 3,902 to 4,029
     - 60 to 62
     - bytes 62 and 63 of line 60, bytes 0 to 61 of line 62
   * - 31
     - 4,032 to 4,159
     - 63 to 64
     - all of lines 63 and 64

The beat of line 2 has strobes on bytes 0, 1 and 4 to 63, and bytes 2 and 3
are left unwritten. Lines 0 to 15 form the first burst, which ends inside
row 7, and the burst of lines 48 to 63 ends inside row 31 at the page
boundary. A write error or an abort acts on such rows through their bursts.
A row counts in rows_written only if every line it touches was in a burst
answered OKAY, an error on a line shared by two rows fails both, and the
last row of an aborted job's prefix can be partly written (see Write errors
and Aborting a ring).

The completion record of a job is one beat with all strobes set (AWLEN 0),
issued after the last write response of the job's rows.

Register port
-------------

Offsets use address bits 11:2, and bits 1:0 are ignored. The port handles one
read and one write at a time. A write is applied at the rising edge after the
one at which the later of its AW and W handshakes completes. Only byte lanes
with their strobe set are written. For write-1-to-clear and write-1-to-set
fields a lane with its strobe clear counts as zeros. Reads of unmapped offsets
return 0, writes to unmapped offsets or read-only fields are ignored, and
every response is OKAY.


Memory formats
==============

Descriptor
----------

A descriptor is 64 bytes (16 words) on a 64-byte boundary.

.. list-table::
   :header-rows: 1
   :widths: 8 10 18 64

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - job_id
     - copied into the completion record
   * - 0
     - 18:16
     - op
     - 0 sum, 1 weighted sum, 2 mean, 3 max, 4 min, 5 SAMPLE (see SAMPLE
       jobs), 6 and 7 reserved
   * - 0
     - 21:20
     - in_fmt
     - 0 FP32, 1 BF16, 2 INT8
   * - 0
     - 25:24
     - out_fmt
     - 0 FP32, 1 BF16, 2 INT32
   * - 0
     - 26
     - relu
     - apply ReLU to the output
   * - 0
     - 27
     - bypass
     - read features around the cache
   * - 0
     - 28
     - irq_en
     - set IRQ_STATUS.done when the record is published
   * - 0
     - 29
     - invalidate
     - invalidate the cache before the job, with the fence rule
   * - 0
     - 30
     - fence
     - wait for every earlier job of the ring to complete
   * - 0
     - 31
     - ext
     - an extension follows in the next ring slot
   * - 0
     - 19, 23:22
     - reserved
     - must be 0
   * - 1
     - 31:0
     - int8_scale
     - FP32 scale of INT8 features (INT8 jobs with FP32 or BF16 output)
   * - 2
     - 31:0
     - node_first
     - first destination node
   * - 3
     - 31:0
     - node_count
     - number of destination nodes, 0 allowed
   * - 4, 5
     - 31:0, 15:0
     - rowptr_base
     - byte address of ``rowptr[0]``, 32-bit pointers
   * - 5
     - 26:16
     - row_len
     - R, elements per feature and output row, 1 to 1,024
   * - 5
     - 27
     - reserved
     - must be 0
   * - 5
     - 31:28
     - wfrac
     - weight fraction bits for an INT8 weighted sum, 0 to 15
   * - 6, 7
     - 31:0, 15:0
     - col_base
     - byte address of ``col[0]``, 32-bit column indices
   * - 7
     - 31:16
     - feat_stride
     - bytes between consecutive feature rows
   * - 8, 9
     - 31:0, 15:0
     - weight_base
     - byte address of ``weight[0]``, FP32 edge weights
   * - 9
     - 31:16
     - out_stride
     - bytes between consecutive output rows
   * - 10, 11
     - 31:0, 15:0
     - feat_base
     - byte address of feature row 0
   * - 11
     - 31:16
     - reserved
     - must be 0
   * - 12
     - 31:0
     - feat_rows
     - rows in the feature table
   * - 13
     - 31:0
     - feat_lines
     - size of the feature table in 64-byte lines
   * - 14, 15
     - 31:0, 15:0
     - out_base
     - byte address of output row 0
   * - 15
     - 31:16
     - reserved
     - must be 0

A 48-bit address is split as bits 31:0 in the first word and bits 47:32 in
bits 15:0 of the second. The element size ``elem`` is 4 bytes for FP32,
2 for BF16 and 1 for INT8, and ``row_bytes = R * elem``. The output element
size ``out_elem`` is 4 for FP32 and INT32 and 2 for BF16, and
``out_row_bytes = R * out_elem``. Node n has the edges ``e`` with
``rowptr[n] <= e < rowptr[n+1]``, its degree is ``d = rowptr[n+1] -
rowptr[n]``, and edge ``e`` names feature row ``col[e]``.

Op 5 is a SAMPLE job, which writes the picks of every node instead of
aggregating (see SAMPLE jobs). It is valid only in an extended descriptor
with sample = 1.

Descriptor extension
~~~~~~~~~~~~~~~~~~~~

A descriptor with ext = 1 is an extended descriptor. It takes two
consecutive ring slots, the descriptor itself at ring index h and a 64-byte
extension at index ``(h + 1) mod 2^RING_SIZE``, so the extension of a
descriptor in the last slot of a ring sits in slot 0. The descriptor's fields
keep their meaning, and the extension adds the sampling fields.

.. list-table::
   :header-rows: 1
   :widths: 8 12 16 64

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 31
     - mark
     - must be 1
   * - 0
     - 18:16
     - mark_op
     - must be 7
   * - 0
     - 30:19, 15:0
     - reserved
     - must be 0
   * - 1
     - 0
     - sample
     - aggregate over a sample of each node's edges
   * - 1
     - 1
     - replace
     - pick with replacement
   * - 1
     - 14:8
     - fanout
     - K, picks per node, 1 to 64
   * - 1
     - 7:2, 31:15
     - reserved
     - must be 0
   * - 2
     - 31:0
     - seed_lo
     - seed bits 31:0
   * - 3
     - 31:0
     - seed_hi
     - seed bits 63:32
   * - 4 to 15
     - 31:0
     - reserved
     - must be 0

Word 0 of an extension is therefore the mark 0x80070000. A version 1.0
descriptor with bit 31 set and op 7 could never be valid, so no descriptor
of that version can carry the mark. With sample = 0 the job is an ordinary
unsampled job, and replace, fanout and seed are ignored, but the reserved
bits of the extension are still checked. A job is sampled when ext = 1,
sample = 1 and the descriptor passes its check. How extended descriptors
are posted, fetched and consumed is given in Extended descriptors.

Descriptor check
~~~~~~~~~~~~~~~~

Every fetched descriptor is checked, together with its extension when ext
is 1. Each failing condition sets one bit of a 16-bit mask. Conditions are
evaluated on the field values as they are.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Fails when
   * - 0
     - BAD_ROW_LEN
     - R is 0 or above 1,024
   * - 1
     - BAD_OP
     - op is 6 or 7, or op is 5 and not (ext is 1 and sample is 1)
   * - 2
     - BAD_IN_FMT
     - in_fmt is 3
   * - 3
     - BAD_OUT_FMT
     - out_fmt is 3, or out_fmt is INT32 and not (in_fmt is INT8 and op is
       sum, weighted sum, max or min) and not (op is 5, ext is 1 and sample
       is 1)
   * - 4
     - BAD_FEAT_ALIGN
     - feat_base bits 5:0 are not 0
   * - 5
     - BAD_FEAT_FIT
     - in_fmt is not 3 and any of these holds: feat_rows is 0,
       ``(feat_rows - 1) * feat_stride + row_bytes`` is above
       ``64 * feat_lines``, or ``feat_base + 64 * feat_lines`` is above 2^48
       (all computed without overflow)
   * - 6
     - BAD_FEAT_STRIDE
     - in_fmt is not 3, and feat_stride is not a multiple of elem or is
       below row_bytes
   * - 7
     - BAD_OUT_STRIDE
     - out_fmt is not 3, and out_stride is not a multiple of out_elem or is
       below out_row_bytes
   * - 8
     - BAD_OUT_ALIGN
     - out_fmt is not 3, and out_base is not a multiple of out_elem
   * - 9
     - BAD_STREAM_ALIGN
     - rowptr_base or col_base bits 1:0 are not 0, or op is weighted sum and
       weight_base bits 1:0 are not 0
   * - 10
     - BAD_WFRAC
     - wfrac is not 0 and not (in_fmt is INT8 and op is weighted sum)
   * - 11
     - BAD_RESERVED
     - any reserved bit of the descriptor is 1
   * - 12
     - BAD_FANOUT
     - ext is 1, sample is 1 and fanout is 0 or above 64
   * - 13
     - BAD_EXT_RESERVED
     - ext is 1 and word 0 of the extension is not the mark 0x80070000, or a
       reserved bit of its words 1 and 4 to 15 is 1
   * - 14
     - BAD_EXT_RING
     - ext is 1 and RING_SIZE is 1 (a ring of two entries)
   * - 15
     - BAD_SAMPLE_OP
     - op is 5, ext is 1, sample is 1, and R is not K or out_fmt is not
       INT32

Bits 12 to 15 are evaluated only when ext is 1. In a ring of two entries a
pair can never be posted, so the extension is not read, bits 12, 13 and 15
are not evaluated, and the job takes one slot (see Extended descriptors).
ext is still 1 there, but sample counts as 0, so op 5 also fails BAD_OP,
and with INT32 output BAD_OUT_FMT.

A descriptor with any bit set is an INVALID job. It is dispatched in order
like any other job, reads nothing beyond its ring slots, ignores its fence
and invalidate flags, and writes only its completion record, with status
INVALID, error code ERR_DESC_CHECK and the mask in word 5. A failing
extension makes the job INVALID in the same way, with the whole mask.

The feature table therefore starts on a 64-byte boundary and is a whole
number of lines long, so a line read inside it never leaves it. The check
does not cover the following, which software must ensure:
``node_first + node_count`` is at most 2^32 - 1, the row-pointer, index,
weight and output ranges do not pass 2^48, and the output rows of a job do
not overlap memory that any job in flight reads.

Completion record
-----------------

A completion record is 64 bytes, written at ``CPL_BASE + 64 * slot``. Bits
not listed are 0.

.. list-table::
   :header-rows: 1
   :widths: 8 10 20 62

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - job_id
     - from the descriptor, 0 for a descriptor fetch error
   * - 0
     - 17:16
     - ring
     - ring of the descriptor
   * - 0
     - 23:20
     - status
     - 0 OK, 1 INVALID, 2 ERROR, 3 ABORTED
   * - 0
     - 31:24
     - code
     - error code (table in Errors and abort)
   * - 1
     - 15:0
     - ring_index
     - ring index of the descriptor
   * - 2
     - 31:0
     - err_node
     - failing node, 0 if none
   * - 3
     - 31:0
     - err_edge
     - failing edge (absolute index e of ``col[e]``), 0 if none or the error
       is not tied to an edge
   * - 4
     - 31:0
     - rows_written
     - output rows of the job every byte of which was written with an OKAY
       response
   * - 5
     - 15:0
     - bad_mask
     - descriptor check mask, nonzero only for INVALID

A job that completes with status OK has code ERR_NONE, err_node 0, err_edge 0
and rows_written equal to node_count.


Registers
=========

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 16 20 12 16 36

   * - Offset
     - Name
     - Access
     - Reset
     - Function
   * - 0x000
     - ID
     - RO
     - 0x41425847
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010100
     - interface version 1.1 in this build (major in bits 31:16, minor in
       bits 15:8, bits 7:0 zero)
   * - 0x008
     - CTRL
     - fields
     - see fields
     - port-1 enable, invalidate, counter clear
   * - 0x00C
     - STATUS
     - RO
     - see fields
     - state in force
   * - 0x010
     - SPLIT
     - RW
     - 0x00000800
     - split threshold in edges
   * - 0x014
     - ABORT
     - W1S
     - 0
     - abort rings
   * - 0x018
     - IRQ_STATUS
     - W1C
     - 0
     - interrupt causes
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - interrupt enables, bits as IRQ_STATUS
   * - 0x020
     - ERR_INFO
     - fields
     - 0
     - first error since clear
   * - 0x024
     - ERR_RING_INDEX
     - RO
     - 0
     - ring index of that error, bits 15:0
   * - 0x028
     - ERR_NODE
     - RO
     - 0
     - failing node of that error
   * - 0x02C
     - ERR_EDGE
     - RO
     - 0
     - failing edge of that error
   * - 0x030
     - CPL_BASE_LO
     - RW
     - 0
     - completion ring base bits 31:6 (bits 5:0 read 0)
   * - 0x034
     - CPL_BASE_HI
     - RW
     - 0
     - completion ring base bits 47:32 in bits 15:0
   * - 0x038
     - CPL_SIZE
     - RW
     - 0
     - bits 4:0, log2 of the number of slots
   * - 0x03C
     - CPL_PROD
     - RO
     - 0
     - bits 15:0, producer index
   * - 0x040
     - CPL_CONS
     - RW
     - 0
     - bits 15:0, consumer index
   * - 0x044
     - CPL_ERR
     - fields
     - 0
     - completion record write error
   * - 0x100 + 0x20 r
     - RING_BASE_LO(r)
     - RW
     - 0
     - ring r base bits 31:6 (bits 5:0 read 0)
   * - 0x104 + 0x20 r
     - RING_BASE_HI(r)
     - RW
     - 0
     - ring r base bits 47:32 in bits 15:0
   * - 0x108 + 0x20 r
     - RING_SIZE(r)
     - RW
     - 0
     - bits 4:0, log2 of the number of entries
   * - 0x10C + 0x20 r
     - RING_CTRL(r)
     - RW
     - 0
     - bit 0 enable, bits 5:4 priority
   * - 0x110 + 0x20 r
     - RING_TAIL(r)
     - RW
     - 0
     - bits 15:0, doorbell
   * - 0x114 + 0x20 r
     - RING_HEAD(r)
     - RO
     - 0
     - bits 15:0, next index to fetch
   * - 0x200 + 8 i
     - CNT_LO(i)
     - RO
     - 0
     - counter i bits 31:0, latches bits 63:32
   * - 0x204 + 8 i
     - CNT_HI(i)
     - RO
     - 0
     - latched high word

Rings are numbered r = 0 to 3 and counters i = 0 to 29. Bits not listed read
0. RW fields of registers not otherwise described read back what was last
written.

VERSION reads 0x00010100 in this build, interface version 1.1, so software
can tell from it that the block accepts the descriptor extension, samples
and runs SAMPLE jobs. Interface version 1.0 read 0x00010000 and had neither.

CTRL
~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 10 12 50

   * - Bit
     - Field
     - Access
     - Reset
     - Function
   * - 0
     - port1_enable
     - RW
     - 1 if ``FEAT_PORTS`` = 2, else 0
     - request the use of feature port 1 (RO 0 with one port built)
   * - 1
     - invalidate
     - W1S
     - 0
     - writing 1 starts a cache invalidate, reads 1 until it has completed
   * - 2
     - counter_clear
     - WO
     - 0
     - writing 1 clears every counter and the counter latch, reads 0

STATUS
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Field
     - Meaning
   * - 0
     - port1_active
     - feature port 1 in use (the setting in force), reset as CTRL bit 0
   * - 1
     - idle
     - no job in flight, no enabled ring of valid RING_SIZE with
       HEAD != TAIL, no invalidate pending or in progress, and no read
       waiting for or outstanding on the descriptor port or a feature port,
       reset 1
   * - 2
     - inval_busy
     - a cache invalidate is pending or in progress
   * - 7:4
     - jobs
     - number of jobs in flight, 0 to 4

A job is in flight from its dispatch until the write response of its
completion record has arrived.

SPLIT
~~~~~

Bits 31:6 hold the split threshold T in edges in place, unscaled. T is the
register value with bits 5:0 cleared, a multiple of 64, and the reset value
0x800 is T = 2048. Bits 5:0 read 0 and are ignored on a write. A value of 0
acts as 64. A node of degree above T is walked as ``ceil(d / T)`` segments
of T edges, the last one shorter. Results do not depend on T. A write
applies to the jobs that the CSR walker starts after it.

ABORT
~~~~~

Writing 1 to bit r (r = 0 to 3) aborts ring r (see Aborting a ring). Bit r reads 1 from
the write until every aborted job of ring r has completed, and 0 otherwise.
Writing 0 has no effect.

IRQ_STATUS and IRQ_ENABLE
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Name
     - Set when
   * - 0
     - done
     - a record of a job with irq_en = 1 is published
   * - 1
     - error
     - a record with status other than OK is published
   * - 2
     - cpl_write_err
     - the write of a completion record receives an error response
   * - 3
     - fetch_err
     - a record for a descriptor fetch error is published (such a record
       never sets done)

IRQ_STATUS bits are cleared by writing 1. When a set event and a clearing
write meet in the same cycle the bit stays set. IRQ_ENABLE has the same bit
layout.

ERR_INFO, ERR_RING_INDEX, ERR_NODE, ERR_EDGE
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 58

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - valid
     - W1C
     - an error is held
   * - 2:1
     - ring
     - RO
     - ring of the failing job
   * - 7:4
     - status
     - RO
     - status of its record
   * - 15:8
     - code
     - RO
     - error code of its record
   * - 31:16
     - job_id
     - RO
     - job_id of its record

When a record with status other than OK is published while valid is 0, its
ring, status, code, job_id, ring_index, err_node and err_edge are loaded and
valid is set. Later errors leave the registers alone until valid is cleared.
Clearing valid leaves the other fields as they are. If a load and a clearing
write meet in the same cycle, the new error is held.

Completion ring registers
~~~~~~~~~~~~~~~~~~~~~~~~~

CPL_BASE_LO, CPL_BASE_HI and CPL_SIZE accept writes only while STATUS.idle is
1 and every ring is disabled, and a write that is accepted also sets CPL_PROD
and CPL_CONS to 0. Otherwise the write is ignored. CPL_SIZE values 1 to 16
set 2^CPL_SIZE slots. Any other value means that no completion ring is set
up, and nothing is dispatched. CPL_PROD and CPL_CONS count modulo
2^CPL_SIZE, and a write to CPL_CONS is stored modulo 2^CPL_SIZE.

CPL_ERR
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 58

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - valid
     - W1C
     - the record in slot CPL_PROD could not be written
   * - 2:1
     - ring
     - RO
     - ring of that record
   * - 31:16
     - job_id
     - RO
     - job_id of that record

See Completion ring for its effect.

Descriptor ring registers
~~~~~~~~~~~~~~~~~~~~~~~~~

RING_BASE_LO, RING_BASE_HI and RING_SIZE of ring r accept writes only while
RING_CTRL(r).enable is 0, and an accepted write also sets RING_HEAD(r) and
RING_TAIL(r) to 0. Writes while the ring is enabled are ignored. RING_SIZE
values 1 to 16 set 2^RING_SIZE entries, and any other value keeps the ring
from being selected. RING_CTRL bit 0 enables the ring, and bits 5:4 set its
priority, 3 being the highest. RING_TAIL is the doorbell. Software writes the
index after the last valid descriptor, and the value is stored modulo
2^RING_SIZE. RING_HEAD is the index of the next descriptor to dispatch.

Counter registers
~~~~~~~~~~~~~~~~~

Counters are 64 bits wide and wrap. A read of CNT_LO(i) returns bits 31:0 of
counter i and copies its bits 63:32, at the same instant, into one latch
shared by all counters. A read of any CNT_HI returns the latch, which is 0
after reset or a counter clear. Reading CNT_LO(i) and then CNT_HI(i) with no
other counter read in between therefore gives a consistent 64-bit value.
When a counter clear and an event meet in the same cycle, the counter reads 0
afterwards. The events are given in Counters.


Rings and dispatch
==================

Descriptor rings
----------------

Ring r holds 2^RING_SIZE(r) slots of 64 bytes at RING_BASE(r) + 64 * index.
A slot holds a descriptor or the extension of the extended descriptor in the
slot before it, and RING_HEAD and RING_TAIL count slots. A ring has work when
RING_HEAD != RING_TAIL. Software writes descriptors into memory, makes them
visible, then writes RING_TAIL. A ring is full at 2^RING_SIZE - 1 slots, and
software must not move RING_TAIL past RING_HEAD.

A ring is eligible when it is enabled, its RING_SIZE is 1 to 16, it has work,
its descriptor at RING_HEAD has arrived in the block (see Descriptor
read-ahead), and it has no descriptor held for a fence. When that descriptor
has ext = 1, carries no extension mark (see Extended descriptors) and
RING_SIZE is 2 or more, the ring is eligible only once both slots of the
pair are posted, ``(RING_TAIL - RING_HEAD) mod 2^RING_SIZE`` being at least
2, and the extension has arrived too. A partly posted pair therefore never
holds back a ring of lower priority. Dispatch takes place only while all of
these hold:

- CPL_SIZE is 1 to 16 and CPL_ERR.valid is 0;
- a completion slot can be reserved (see Completion ring);
- fewer than four jobs are in flight;
- no cache invalidate is pending, unless the job bypasses the cache (a
  bypassed job never looks the cache up, so it is dispatched during an
  invalidate).

The command processor selects one eligible ring at a time. The ring with the
highest priority wins. Among eligible rings of equal priority, selection
rotates, and the winner is the first eligible ring after the one that was
last selected at that priority, in the order 0, 1, 2, 3, 0. After reset the
rotation of every priority starts at ring 0.

If the selected ring's descriptor read returned an error, a descriptor fetch
error job is dispatched. Otherwise the descriptor is checked. The fence and
invalidate flags of an INVALID descriptor are ignored, so it never holds its
ring. A descriptor at RING_HEAD with invalidate set, or with fence set while
an earlier job of its ring is in flight, is checked before its ring can be
selected, and nothing is dispatched from any ring during that check. A valid
descriptor with fence or invalidate set is held inside the block while any
earlier job of its ring is in flight. Its ring is not eligible meanwhile, and
other rings are selected. When the wait is over, a held descriptor with
invalidate set starts a cache invalidate, which must complete before it is
dispatched, and a held descriptor with only fence set is dispatched. All other
descriptors are dispatched at once. A slot is read once, unless its ring is
disabled or aborted before it is dispatched (see Descriptor read-ahead).

Descriptor read-ahead
---------------------

Descriptors are read before their ring is selected. For every enabled ring
with a valid RING_SIZE, the command processor reads the ring's slots in ring
order from RING_HEAD towards RING_TAIL, up to four slots ahead of dispatch, an
extension taking one of the four. Priority is decided only among the rings
whose descriptor at RING_HEAD has arrived. A higher-priority ring whose read
is still in flight is therefore passed over, and a lower-priority ring whose
descriptor is present is dispatched in its place. A ring whose descriptor at
RING_HEAD has arrived always wins over every ring of lower priority. Clearing
RING_CTRL.enable or aborting the ring discards the descriptors it has read
ahead, and they are read again once the ring is enabled. Slot reads
requested before then can still be issued afterwards, and their data is
discarded.

Dispatch reserves the next completion slot, loads the job and advances
RING_HEAD by one, or by two for a pair. Jobs receive completion slots and
write their records in dispatch order. Up to four jobs are in flight at once,
from any rings, and they flow through the engine in dispatch order.

Ordering between jobs
---------------------

A job with fence or invalidate set is dispatched only after every earlier
job of its ring has completed, so it sees every row that those jobs wrote.
Jobs without these flags are unordered. Such a job may read row pointers,
indices, weights and features before or after any earlier job writes its
rows, and jobs of different rings are never ordered by the engine. The
feature cache does not see the engine's own writes or any other write, so a
cached job that reads rows written since the last invalidate can return
stale data.

Cache invalidate
----------------

An invalidate is requested by writing CTRL.invalidate or by a valid descriptor
with invalidate set (after its fence wait). While it is pending, nothing is
dispatched from any ring. It completes once no job that uses the cache is in
flight and every tag has been cleared. Jobs in flight complete with the cache
contents they started with. Requests that are pending at the same time are
served by one clear. When ``CACHE_KB`` is 0 there is nothing to clear, and an
invalidate completes once its wait is over.

Completion ring
---------------

The completion ring has 2^CPL_SIZE slots at CPL_BASE. CPL_PROD is the slot
in which the next record will be published, and CPL_CONS, written by
software, is the next slot that software will read. The slots from CPL_CONS
up to CPL_PROD hold published records that software has not yet consumed.
With ``reserved`` the number of jobs in flight, a job may be dispatched only
if ``(CPL_PROD + reserved - CPL_CONS) mod 2^CPL_SIZE < 2^CPL_SIZE - 1``. A
full completion ring therefore holds dispatch and never stalls a job in
flight.

A record is published when the write response for it is OKAY and every
earlier record has been published. Publishing advances CPL_PROD past its slot
and sets the IRQ_STATUS bits that the record calls for. CPL_PROD never
passes a record that is not yet in memory.

If the write response of a record is an error, the record is not published.
IRQ_STATUS.cpl_write_err is set, and CPL_ERR is loaded with the ring and
job_id of the record and valid is set, so CPL_PROD stays on the failed slot.
Dispatch stops while CPL_ERR.valid is 1. Jobs already in flight complete and
write their records, which wait. Clearing CPL_ERR.valid gives up the failed
slot. CPL_PROD passes it, then publishes the waiting records that were
answered OKAY in order, and stops at the next failed one, if any, loading
CPL_ERR for it. A given-up slot sets no done or error bit.

Descriptor fetch errors
-----------------------

When a descriptor read returns an error, the job is dispatched as a fetch
error job. It reads and writes nothing further and its record has job_id 0,
the ring and ring_index of the descriptor, status ERROR and code
ERR_DESC_FETCH. RING_HEAD advances past the descriptor and the ring continues
with the next one. The cases of an extended descriptor follow.

Extended descriptors
--------------------

An extended descriptor and its extension are dispatched as one job. Its
completion record carries the ring index h of the descriptor, and RING_HEAD
advances by two, from the last slot of the ring to slot 1 when the pair
wraps. The check covers both slots (see Descriptor check), and a fence or
invalidate flag holds the pair as one.

A slot at RING_HEAD whose word 0 has bit 31 set and bits 18:16 equal to 7
carries an extension mark. It is taken for the extension of a pair whose
descriptor could not be read, and it is consumed silently. RING_HEAD
advances by one, and no job, completion slot or record is used for it. The
other bits of its word 0 are not looked at, and no second slot needs to be
posted. When this happens relative to dispatches of other rings is free. A
descriptor with ext = 1 and op 7 therefore also passes without a record, and
so does its extension.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Case at ring index h
     - Completion records
     - RING_HEAD advances by
   * - descriptor with ext = 1 and its extension read without error
     - one, of the job (INVALID when the check fails)
     - 2
   * - ext = 1 in a ring of two entries
     - one INVALID record with BAD_EXT_RING, ring_index h
     - 1
   * - SLVERR or DECERR on the descriptor's slot
     - one ERROR record, ERR_DESC_FETCH, ring_index h
     - 1, and the extension's slot is then consumed silently as a marked
       slot
   * - descriptor read with ext = 1, SLVERR or DECERR on the extension
     - one ERROR record, ERR_DESC_FETCH, ring_index h
     - 2
   * - SLVERR or DECERR on both slots
     - two ERROR records, ERR_DESC_FETCH, ring_index h and
       ``(h + 1) mod 2^RING_SIZE``
     - 1 and 1
   * - marked slot
     - none
     - 1

Every ERR_DESC_FETCH record has job_id 0, also when the descriptor's own slot
was read, and a pair that fails its fetch is not checked. A failed pair
therefore gives exactly one record unless both of its reads fail, because
the block cannot tell that a slot whose read failed held an extension.

In a ring of two entries (RING_SIZE 1) the ring is full with one slot
posted. A descriptor with ext = 1 makes that ring eligible alone and fails
BAD_EXT_RING. Its extension is not read. If software posts the extension
later, it reaches RING_HEAD as a marked slot and is consumed silently.

Interrupt
---------

``irq_o`` is the OR of IRQ_STATUS & IRQ_ENABLE, registered. Software clears
the causes it has handled by writing 1 to them.


Neighbor sampling
=================

A sampled job aggregates every node over a sample of at most K of its edges
instead of all of them. The sample of node n is a function of the seed, n,
the node's degree d, K and replace alone. It does not depend on timing, the
build parameters, the split threshold, the cache, other jobs or an abort, so
software can reproduce any sample.

Picks
-----

For node n with edge base ``b = rowptr[n]`` and degree d, a sampled job
takes the picks p_0 to p_{d'-1}, positions relative to b, in this order (pick
order):

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Case
     - d'
     - Picks
   * - d = 0
     - 0
     - none
   * - replace = 0, 1 <= d <= K
     - d
     - ``p_i = i``, with no generator output used
   * - replace = 0, d > K
     - K
     - for i = 0 to K - 1, with ``j = d - K + i`` and the candidate
       ``t = floor(u_i * (j + 1) / 2^32)``, ``p_i = j`` if t is among
       p_0 to p_{i-1}, and ``p_i = t`` otherwise
   * - replace = 1, d >= 1
     - K
     - ``p_i = floor(u_i * d / 2^32)``

The third case is Floyd's algorithm, and a pick that takes j because its
candidate was already picked is a Floyd replacement. Without replacement the
picks are distinct. With replacement a position can be picked more than
once. Every pick uses its own u_i, whether it is replaced or not.

The map ``floor(u * m / 2^32)``, with m = j + 1 or d, gives each of the m
results to ``floor(2^32 / m)`` or ``ceil(2^32 / m)`` of the 2^32 values of u.
Each result's probability therefore differs from 1/m by less than 2^-32.
This bias is part of the rule.

Generator
---------

u_i is a 32-bit word of Threefry-2x32 with 20 rounds. Block c of node n has
the key ``(k0, k1) = (seed bits 31:0, seed bits 63:32)`` and the counter
``(c0, c1) = (c, n)``. Word 0 of block c is ``u_{2c}`` and word 1 is
``u_{2c+1}``, so one block gives two picks and a node uses the blocks
``c = floor(i / 2)`` of its picks. All arithmetic is modulo 2^32.

.. code-block:: python

   ROTATION = (13, 15, 26, 6, 17, 29, 16, 24)
   PARITY = 0x1BD11BDA
   MASK = 0xFFFFFFFF

   def rotl32(x, r):
       return ((x << r) | (x >> (32 - r))) & MASK

   def threefry2x32_20(k0, k1, c0, c1):
       ks = (k0, k1, PARITY ^ k0 ^ k1)
       x0 = (c0 + ks[0]) & MASK
       x1 = (c1 + ks[1]) & MASK
       for r in range(20):
           x0 = (x0 + x1) & MASK
           x1 = rotl32(x1, ROTATION[r % 8]) ^ x0
           if r % 4 == 3:            # key injection s = 1 to 5
               s = (r + 1) // 4
               x0 = (x0 + ks[s % 3]) & MASK
               x1 = (x1 + ks[(s + 1) % 3] + s) & MASK
       return x0, x1                 # word 0, word 1

   def u(seed, n, i):
       return threefry2x32_20(seed & MASK, seed >> 32, i // 2, n)[i % 2]

The independent reference is the ThreeFry generator of the randomgen
package. ``ThreeFry(key=seed, counter=((n << 32) | c) - 1, number=2,
width=32).random_raw(2)`` returns words 0 and 1 of block c of node n, the
counter being taken modulo 2^64, because randomgen steps its counter before
each block.

.. list-table::
   :header-rows: 1
   :widths: 30 14 12 22 22

   * - Seed
     - n
     - c
     - Word 0
     - Word 1
   * - 0
     - 0
     - 0
     - 0x6B200159
     - 0x99BA4EFE
   * - 0x2222222211111111
     - 7
     - 6
     - 0x36E7F0AB
     - 0x20BA3A0B

The picks below use the seed 0x2222222211111111.

.. list-table::
   :header-rows: 1
   :widths: 6 6 6 10 44 28

   * - n
     - d
     - K
     - replace
     - u_0 to u_{K-1}
     - Picks
   * - 7
     - 100
     - 5
     - 0
     - 0x0FA93B1D, 0x2FB72A85, 0x91CDEC88, 0xF80876B1, 0x1089B681
     - 5, 18, 55, 95, 6
   * - 7
     - 100
     - 5
     - 1
     - as above
     - 6, 18, 56, 96, 6
   * - 7
     - 3
     - 5
     - 0
     - not used
     - 0, 1, 2
   * - 7
     - 3
     - 5
     - 1
     - as above
     - 0, 0, 1, 2, 0
   * - 0
     - 8
     - 6
     - 0
     - 0xF242819B, 0x0E6E85FA, 0x9E8BC6E4, 0x81DA2CD3, 0x18844DAE,
       0xD8DED571
     - 2, 0, 3, 5, 6, 7, the last three being Floyd replacements

Sampled nodes
-------------

d' is the number of picks of a node, and for an unsampled job d' = d.
After the picks are formed, a node of a sampled job behaves as a node of
degree d' whose edges are its picks, numbered j = 0 to d' - 1 in pick order.
Edge j is the edge ``b + p_j``, with the column index ``col[b + p_j]`` and,
for a weighted sum, the weight ``weight[b + p_j]``. Accordingly:

- the summation order takes the node's edges in pick order (see Summation
  order);
- mean divides by d' (see Normalization);
- a node with d' = 0, which is a node with d = 0, writes the zero row, and
  runs of such nodes are runs of degree-0 nodes as before;
- a position picked twice with replacement contributes twice;
- d' is at most 64 and the split threshold at least 64, so a sampled node is
  never split;
- an error names the edge ``b + p_i`` of the first failing pick (see Read and
  index errors).

The row-pointer checks use the degree d in the graph as for any job. Every
other field of a sampled job has its usual meaning, and every aggregation op,
format and flag of the descriptor can be sampled.

SAMPLE jobs
-----------

A SAMPLE job (op 5) forms the picks of every node exactly as a sampled job
does, and writes them as output rows instead of aggregating. Output row n is
K 32-bit words at ``out_base + n * out_stride``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Word
     - Value
   * - i < d'
     - ``col[b + p_i]``, the column index of pick i, in pick order
   * - d' <= i < K
     - 0xFFFFFFFF

Every node of the job writes its row, so a node of degree 0 writes K words of
0xFFFFFFFF. R must equal K and out_fmt must be INT32, which gives
``out_row_bytes = 4K`` (see Descriptor check). With replacement a column
index can appear more than once in a row.

The rows of a SAMPLE job list exactly the edges that an aggregation job with
the same graph, seed, fanout and replace uses: word i of row n is the column
index of edge j = i of node n in the summation order. Software runs a SAMPLE
job to learn the sampled neighbors of one hop and an aggregation job to
reduce over them.

A SAMPLE job reads its descriptor pair, its row pointers and the lines
holding the column indices of its picks, and never a feature line or a
weight line. Each picked index is still checked against feat_rows, so the
feature-table fields and in_fmt must pass the descriptor check although no
feature is read. relu, bypass, int8_scale and weight_base are ignored, and
wfrac must be 0. Fence and invalidate keep their meaning.

The rows are written under the rules of the output port, in node order, and
the job's completion record follows its rows, in dispatch order with the
records of every other job. A job that completes with status OK has
rows_written equal to node_count. Errors follow Read and index errors for a
sampled job (a picked index not below feat_rows, or a pick line whose read
failed, fails the node at the first failing pick in pick order), and write
errors and abort follow Write errors and Aborting a ring, as for any job.


Aggregation
===========

Rows and lanes
--------------

Elements are read from the feature rows and converted to lanes as follows:

- FP32 elements are taken as they are;
- BF16 elements become FP32 by appending 16 zero bits;
- INT8 elements are sign-extended to INT32;
- every FP32 lane holding a NaN becomes the canonical NaN 0x7FC00000.

For a weighted sum with FP32 or BF16 features, each lane of edge j is
multiplied by the edge's FP32 weight ``w_j`` (a NaN weight counts as a NaN,
and for a sampled job ``w_j = weight[b + p_j]``)
with one binary32 rounding. For a weighted sum with INT8 features, each
weight is first converted once to a signed 16-bit fixed-point value
``w16_j = sat16(rne(w_j * 2^wfrac))``, where rne rounds to the nearest
integer with ties to even, sat16 clamps to -32,768 to 32,767, infinities
saturate and a NaN weight becomes 0. Each INT8 lane is then multiplied by
``w16_j`` exactly.

Summation order
---------------

The order below is normative for sum, weighted sum and mean with FP32 or BF16
features. INT32 arithmetic is exact modulo 2^32, and max and min are
associative and commutative under the rules of Arithmetic, so for INT8
features and for max and min any order gives the same bits.

The edges of a node are numbered j = 0 to d - 1 in CSR order across all its
segments. For a node of a sampled job they are its picks, numbered
j = 0 to d' - 1 in pick order, and d' takes the place of d below. The chunk
count is ``C = ceil(R / 64)``. A row of R at most 32 is a short row, with a
row slot of S = 8, 16 or 32 lanes (the smallest of these that holds R) and
``k = 64 / S`` rows per group. Every other row is a long row, cut into C
chunks of 64 elements, the last one holding ``R - 64 * (C - 1)`` elements.
The number of partial accumulators P is 8 for short rows and for C = 1, 4 for
C = 2 or 3, 2 for C = 4 to 7 and 1 for C of 8 or more.

Groups are formed as follows:

- short rows: group g holds rows of edges gk to gk + k - 1 in positions 0 to
  k - 1 (the last group of a node can be partial), and the group value is the
  pairing tree over those positions;
- long rows: group g is the row of edge g, and every chunk is treated alike
  and independently.

The pairing tree over 2^m positions adds position 2i to position 2i + 1, then
the results in pairs in the same way, until one value remains. An absent
position passes its partner through unchanged. The node result per lane is
then:

.. code-block:: python

   def add(a, b):                    # None is an absent value
       if a is None:
           return b
       if b is None:
           return a
       return fp32_add(a, b)         # binary32, round to nearest even

   def tree(values):                 # len(values) is a power of two
       while len(values) > 1:
           values = [add(values[2 * i], values[2 * i + 1])
                     for i in range(len(values) // 2)]
       return values[0]

   def node_result(groups, P):       # group values of one node, g = 0, 1, ...
       partial = [None] * 8
       for g, value in enumerate(groups):
           partial[g % P] = add(partial[g % P], value)
       return tree(partial)

Each partial is a left fold over its groups in increasing g that starts from
its first group and never from zero, so a node whose rows are all -0 sums to
-0. For P = 4 the result is ``(S0 + S1) + (S2 + S3)``, for P = 2 ``S0 + S1``
and for P = 1 ``S0``.

The split threshold, the segment boundaries, the cache, the ports and any
other timing leave every node's bits unchanged. Nodes of short rows may share
a lane group with following nodes, each node's rows then sitting in an
aligned block of 2^ceil(log2 r) positions for its r rows. The pairing tree
within such a block is the tree over the node's rows alone, so sharing does
not change the group value. For max and min the next node's first edges may
also fill free row positions of a group, which is allowed only because their
order is free.

Arithmetic
----------

FP32 arithmetic is IEEE 754 binary32 with round to nearest even, subnormal
inputs and results kept (no flush to zero), and no exception flags. Every NaN
that an operation produces is the canonical NaN 0x7FC00000. This includes
Inf - Inf, 0 * Inf and any operation with a NaN operand.

Max and min order -0 below +0. If any operand is a NaN the result is the
canonical NaN. Otherwise max returns the larger and min the smaller operand,
and equal operands give that value. INT8 max and min compare signed INT32
lanes.

INT8 sums, weighted sums and means accumulate in INT32 with wrap-around
modulo 2^32, as NumPy int32 does.

Normalization
-------------

Let ``A`` be the node result, an FP32 value for FP32 and BF16 features or an
INT32 value for INT8 features. The degree here is d', which is d for an
unsampled job. For d' of at least 1 the exact value ``V`` of
each lane is:

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Features
     - Op
     - V
   * - FP32, BF16
     - sum, weighted sum, max, min
     - A
   * - FP32, BF16
     - mean
     - A * M * 2^-(31+L)
   * - INT8
     - sum, max, min
     - A * int8_scale
   * - INT8
     - weighted sum
     - A * int8_scale * 2^-wfrac
   * - INT8
     - mean
     - A * int8_scale * M * 2^-(31+L)

The degree reciprocal is an exact integer function of the degree:
``L = floor(log2(d'))`` and ``M = floor(2^(31+L) / d')``, so M lies in
[2^30, 2^31] and equals 2^31 when d' is a power of two. Products are exact
(A and M as integers or binary32 values, int8_scale as a binary32 value).
A NaN in A or int8_scale gives a NaN, Inf times 0 gives a NaN, and a zero
keeps the sign that exact multiplication gives it.

ReLU, when set, replaces a negative V and -0 with +0 and leaves a NaN as
the canonical NaN. V is then converted to the output format with one rounding:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Output
     - Conversion
   * - FP32
     - round to nearest even into binary32 (A itself when V = A), subnormals
       kept, overflow to infinity, NaN to 0x7FC00000
   * - BF16
     - round to nearest even into BF16 directly from V, subnormals kept,
       overflow to infinity, NaN to 0x7FC0
   * - INT32
     - A itself, with no scale (for an INT8 weighted sum A is the sum of
       products with ``w16``), and ReLU replacing a negative value with 0

Output formats allowed for each input format:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Features
     - Ops
     - Outputs
   * - FP32, BF16
     - sum, weighted sum, mean, max, min
     - FP32, BF16
   * - INT8
     - sum, weighted sum, max, min
     - FP32, BF16, INT32
   * - INT8
     - mean
     - FP32, BF16

A node of degree 0 (d' = 0) writes a zero row (every element +0 or
integer 0) for every op and format, with or without ReLU.

A node's row is normalized and written only after every feature read of the
node has returned and been retired without error. A node that fails writes
no byte.


Errors and abort
================

Error codes
-----------

.. list-table::
   :header-rows: 1
   :widths: 8 22 12 58

   * - Code
     - Name
     - Status
     - Cause
   * - 0
     - ERR_NONE
     - OK
     - no error
   * - 1
     - ERR_DESC_FETCH
     - ERROR
     - the descriptor read returned an error
   * - 2
     - ERR_DESC_CHECK
     - INVALID
     - the descriptor failed its check
   * - 3
     - ERR_ROWPTR_READ
     - ERROR
     - a row-pointer line read returned an error
   * - 4
     - ERR_ROWPTR_BAD
     - ERROR
     - a row pointer is below its predecessor or above the final pointer
   * - 5
     - ERR_INDEX_READ
     - ERROR
     - a column-index line read returned an error
   * - 6
     - ERR_WEIGHT_READ
     - ERROR
     - a weight line read returned an error
   * - 7
     - ERR_INDEX_RANGE
     - ERROR
     - a column index is not below feat_rows
   * - 8
     - ERR_FEAT_READ
     - ERROR
     - a feature line read returned an error
   * - 9
     - ERR_OUT_WRITE
     - ERROR
     - an output row write returned an error
   * - 10
     - ERR_ABORT
     - ABORTED
     - the ring was aborted

Read and index errors
---------------------

Errors of row pointers, indices, weights and features are resolved in CSR
order. The failing node is the first node of the job, in node order, that
meets any of these:

- its ``rowptr[n]`` or ``rowptr[n+1]`` lies in a row-pointer line whose read
  failed (ERR_ROWPTR_READ), or the line of the final pointer failed, which
  makes node_first the failing node;
- ``rowptr[n+1] < rowptr[n]`` or ``rowptr[n+1] > rowptr[node_first +
  node_count]`` (ERR_ROWPTR_BAD);
- one of its edges has its column index in a failed line (ERR_INDEX_READ),
  its weight in a failed line (ERR_WEIGHT_READ), an index not below feat_rows
  (ERR_INDEX_RANGE), or a feature line whose read failed (ERR_FEAT_READ).

Within the failing node the error of the lowest failing edge is reported,
with that edge in err_edge. If that edge fails in more than one way, the
code is the first of ERR_INDEX_READ, ERR_WEIGHT_READ, ERR_INDEX_RANGE and
ERR_FEAT_READ. Row-pointer errors report err_edge 0.

For a sampled job the edges of a node are its picks, and an index or weight
line has failed for a pick when the read that its lookup used returned an
error. Within the failing node the error of the first failing pick in pick
order is reported, with ``b + p_i`` in err_edge, for range and read errors
alike. This need not be the lowest failing edge number. With
``p_0 = 57`` and ``p_1 = 12`` both naming rows not below feat_rows, err_edge is
``b + 57``. A pick that fails in more than one way takes its code in the
same order.

Every node before the failing node is written in full. The failing node and
every later node of the job write nothing. The job may still issue reads for
later edges, and every read returns and is consumed. The record has status
ERROR, the code, err_node, err_edge, and rows_written equal to the number of
nodes before the failing node (unless a write also failed). Other jobs and
rings are not affected.

A feature line that fails on a cache fill can also fail nodes of other
jobs (see Concurrent requests).

Write errors
------------

When a row burst of a job receives an error response, no burst of that job
starts afterwards. Bursts already issued complete, and their rows land or
fail as their responses say. The job goes on reading and draining and its
record has status ERROR, code ERR_OUT_WRITE, err_node equal to the first
node in CSR order with a byte in a failing burst, err_edge 0, and
rows_written equal to the number of the job's rows every byte of which lies
in bursts answered OKAY. Which bursts were issued before the error response
arrived depends on timing. A job that already has a read error keeps its read
error as the code if its failing node comes first in CSR order, and
otherwise reports ERR_OUT_WRITE.

Errors on the completion record itself are handled by CPL_ERR (see
Completion ring).

Aborting a ring
---------------

Writing 1 to ABORT bit r takes effect in the cycle after the write. It clears
RING_CTRL(r).enable, so the ring dispatches nothing more, and it aborts every
job of ring r in flight. A descriptor of ring r that is being fetched or is
held for a fence is not dispatched, and RING_HEAD(r) does not move for it,
nor for its extension. RING_HEAD and RING_TAIL are otherwise unchanged, so
the descriptors left in the ring run when the ring is enabled again.

An aborted job stops where it is. The CSR walker reads no further row pointers
and ends any open node, every further item of the job is dropped, and no
further row of the job is normalized. Row-pointer lines requested before the
abort takes effect can still be issued on the descriptor port. No write burst
holding a row of the job starts later than 64 cycles after the cycle in which
the abort took effect. Reads already issued return and are consumed, after
which the record is written with status ABORTED, code ERR_ABORT, err_node 0,
err_edge 0 and rows_written counting the rows every byte of which lies in
bursts answered OKAY. The rows in memory are a prefix of the job's rows in
node order. The last row of that prefix can be partly written when a burst
boundary falls inside it, and rows_written does not count such a row.

Abort and completion can meet. A job whose last row has already reached the
writeback when the abort takes effect completes with the status it would
have had, and a job that has already failed can report either ERROR or
ABORTED. With either status its rows are a prefix as for an abort, counted
in rows_written, and an ERROR record keeps its code, err_node and err_edge.
The order is free in both cases. Tests must accept either status,
and rows_written and the rows in memory must agree with the record.

Jobs of other rings are not affected. A write to ABORT bit r when ring r has
no job in flight only clears its enable bit.


Counters
========

Counter events
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 20 56 18

   * - Index
     - Name
     - Event
     - Kind
   * - 0
     - ACTIVE
     - cycles with at least one job in flight
     - timing
   * - 1
     - FEAT_BEATS0
     - R beats accepted on feature port 0
     - see below
   * - 2
     - FEAT_BEATS1
     - R beats accepted on feature port 1
     - see below
   * - 3
     - TREE_BUSY
     - cycles in which a lane group, or half a chunk, enters the reduction
       tree
     - timing
   * - 4
     - INDEX_STALL
     - cycles in which gather issue can take an edge but the next edge of an
       unsampled job is not available because its index or weight line has
       not arrived
     - timing
   * - 5
     - EDGES
     - edges passed to gather issue, the picks of sampled jobs included
     - exact
   * - 6
     - ROWS
     - output rows every byte of which was written with an OKAY response,
       counted at the last such response
     - exact without write errors
   * - 7
     - CACHE_LOOKUP
     - line requests of cached jobs accepted by the feature cache (a replay
       is not counted again)
     - exact
   * - 8
     - CACHE_HIT
     - lookups that found the line present
     - timing
   * - 9
     - CACHE_MISS
     - lookups that allocated an MSHR and so issued a fill read
     - timing
   * - 10
     - CACHE_MERGE
     - lookups that joined an MSHR fetching the line (fast misses)
     - timing
   * - 11
     - CACHE_BYPASS
     - feature reads that write a reorder entry directly (reads of bypassed
       jobs, of every job when ``CACHE_KB`` is 0, and non-allocating misses)
     - see below
   * - 12
     - PF_N
     - N, demand line references of the index streams
     - exact
   * - 13
     - PF_P
     - P, prefetch lookups
     - timing
   * - 14
     - PF_A
     - A, demand misses sent to memory
     - timing
   * - 15
     - PF_ALPHA
     - alpha, demand misses that found the line in flight
     - timing
   * - 16
     - PF_B
     - B, prefetches sent to memory
     - timing
   * - 17
     - PF_BETA
     - beta, prefetch lookups that found the line in flight
     - timing
   * - 18
     - PF_D
     - D, prefetched lines that received a demand reference
     - timing
   * - 19
     - PF_DELTA
     - delta, prefetched lines released without a demand reference
     - timing
   * - 20
     - PF_MD
     - md, demand lookups classified as full-latency misses
     - timing
   * - 21
     - PF_MF
     - mf, demand lookups classified as fast misses
     - timing
   * - 22
     - PF_MP
     - mp, prefetch lookups classified as sent to memory
     - timing
   * - 23
     - PF_M
     - m, demand lookups classified as misses of either kind
     - timing
   * - 24
     - PICKS
     - picks formed, d' for each node of a sampled job
     - exact
   * - 25
     - PICK_REPLACE
     - Floyd replacements
     - exact
   * - 26
     - PICK_LOOKUP
     - pick-line lookups, one per pick for its index line and, in a weighted
       sum, one more for its weight line
     - exact
   * - 27
     - PICK_HIT
     - lookups that found their line already read
     - timing
   * - 28
     - PICK_MISS
     - lookups that read their line
     - timing
   * - 29
     - PICK_MERGE
     - lookups that joined a read of their line in flight
     - timing

Counters count from reset or the last counter clear, over all jobs. A count
marked exact is a function of the jobs and their memory responses alone, for
every job that is not aborted. Timing counts also depend on latency,
backpressure and the order of events, and tests check them only through the
identities below.

For a bypassed job, or any job when ``CACHE_KB`` is 0, FEAT_BEATS0 +
FEAT_BEATS1 and CACHE_BYPASS each grow by exactly the job's line requests,
which is the sum over its edges of the lines each feature row overlaps. For
a cached job the split between ports and the beat count depend on the cache
state.

Index stream accounting
-----------------------

The index streams keep the prefetch accounting of the reference thesis
"Multilevel cache management and hardware prefetch in integrated cache
memories", section 3.3 and its figure 3.1, applied per 64-byte line to the
column-index stream and, for a weighted sum, to the weight stream. Each
stream holds a window of lines in the index buffer, and a lookup matches only
lines of the same job and stream. The outstanding-request list of the thesis
is the set of lines in flight.

- A demand reference is made once for each line that the consumer enters,
  when the first edge of the line is handed on. It counts in N and is looked
  up. A line present is a hit. A line in flight is a fast miss (alpha, mf, m).
  Otherwise a read is sent (A, md, m).
- A prefetch lookup counts in P. A line present is dropped as a hit. A line
  in flight is dropped (beta). Otherwise a read is sent (B, mp).
- A line brought by prefetch counts once in D at its first demand reference,
  whether it is still in flight or has arrived, and once in delta if it is
  released, at job end or on abort, without any demand reference.

Tagged prefetch keeps the window full. A line brought by prefetch carries tag
0 until its first demand reference, which sets the tag and looks up the line
at the run-ahead distance ahead. A demand miss, the opening of a stream and
any rise of the distance look up every line up to the distance ahead.
Prefetch never passes the last line of the stream. The distance itself is
set by the hardware and is not part of the specification.

N is exact. For the column-index stream of a job it is the number of lines
holding ``col[e]`` for the edges handed on, and the same holds for the
weight stream of a weighted sum. For an unsampled job that completes with
status OK this is every line holding an index (or weight) of the job. The other
accounting counts depend on timing. Whenever no job is in flight, and the
counters were last cleared while none was, these identities hold:

- PF_M = PF_MD + PF_MF;
- PF_MD = PF_A, PF_MF = PF_ALPHA and PF_MP = PF_B (counted once at the send
  and once at the classification);
- PF_A + PF_B equals the number of index and weight line reads of the index
  streams, pick-line reads not included, every line being read at most once
  per job and stream, and for jobs that all
  completed with status OK it equals PF_N;
- PF_D + PF_DELTA = PF_B, the lines brought by prefetch and released, and
  PF_DELTA is 0 if every job completed with status OK;
- PF_N is at least PF_M, and PF_P is at least PF_B + PF_BETA.

For the feature cache, at the same times, CACHE_HIT + CACHE_MISS +
CACHE_MERGE is at most CACHE_LOOKUP, and FEAT_BEATS0 + FEAT_BEATS1 =
CACHE_MISS + CACHE_BYPASS.

Pick accounting
---------------

A sampled job opens empty index streams, so it adds nothing to counters 12
to 23, and its index and weight lines are counted by the pick counters
alone. For every node of a sampled job before the failing node of a
row-pointer error, or every node if there is none, PICKS grows by d',
PICK_REPLACE by the node's Floyd replacements and PICK_LOOKUP by d', or by
2d' in a weighted sum. A pick that fails or names a failed line is counted
like any other. For an aborted job these counts stop at the abort, which
depends on timing, and tests check the three exactly only on jobs that are
not aborted. EDGES grows by the same amount as PICKS for a sampled job.
For a valid unsampled job that is not aborted, EDGES grows by the degrees
of the nodes before the failing node of a row-pointer error, or of every
node if there is none.
A SAMPLE job counts here as a sampled job that is not a weighted sum, and
it adds nothing to the feature and cache counters (1, 2 and 7 to 11). Its
rows count in ROWS like any other rows.

A lookup matches only lines read for its own job. It is a hit when the line
has been read and is still held, a merge when the read is in flight, and a
miss otherwise, and a miss reads the line. Which of the three a lookup is
depends on timing, also within one job, because a line that is no longer
needed can be released and read again. Whenever no job is in flight, and
the counters were last cleared while none was, these identities hold:

- PICK_HIT + PICK_MISS + PICK_MERGE = PICK_LOOKUP;
- PICK_MISS equals the number of pick-line reads on the descriptor port.


Concurrent requests
===================

The table gives the outcome wherever two requests meet on one address or
resource. Where it says that the order is free, tests must accept every
outcome listed.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - two edges of one node, or of different nodes or jobs, name the same
       feature line
     - each edge has its own reorder entry and contributes exactly once.
       A bypassed job reads the line once per edge. For a cached job hit,
       miss or merge depends on timing, and the line is read again only
       after an eviction or an errored fill, or for a request that cannot
       join the fetch in flight (next rows)
   * - a line request meets a fill of the same line, or a second miss to a
       line already in flight
     - the request joins the fetch while one of its 8 target slots is free,
       whatever the time between the two requests, and receives the fill's
       data. Two requests for an absent line in consecutive cycles, with an
       MSHR free in the bank, thus give one read, one CACHE_MISS and one
       CACHE_MERGE. A request that comes
       after the fill is installed hits. A request that finds the 8 target
       slots taken, or no free MSHR in its bank, reads the line itself
       (counted in CACHE_BYPASS), or hits if the fill is installed first,
       the order being free
   * - a fill returns an error while requests wait on it
     - every request that joined the fetch receives the error, whichever
       job it belongs to, and a hit never returns an error. The line is not
       installed. A request that comes after the error response has been
       taken by the cache reads the line again, even while earlier requests are still
       receiving the error. Whether a request made close to the error
       response joins the fetch or reads the line again is free
   * - a fill needs a victim way that a hit still in the pipeline reads
     - the hit receives the old line, and the fill waits
   * - two rows of one job share an output line
     - they are written in one beat with strobes for both
   * - rows of two jobs share an output line
     - each job writes its own beat with its own strobes, in dispatch order
       on one AWID, so where bytes overlap the later job's data remains
   * - a job reads memory that an earlier job of its ring writes
     - ordered only if the later job has fence or invalidate set, otherwise
       the order is free. Jobs of different rings are never ordered
   * - a RING_TAIL write meets the selection of its ring
     - the new tail is used from the next selection, and whether the
       selection in the same cycle sees it is free
   * - two eligible rings at one priority
     - rotation, starting after the ring last selected at that priority
   * - a CPL_CONS write meets a dispatch
     - the new value is used from the next cycle, and whether the dispatch
       in the same cycle sees it is free
   * - abort meets the completion of a job of the ring
     - status OK (or the job's own error) or ABORTED, the order being free,
       with rows and rows_written consistent with the record
   * - abort meets an error of the same job
     - ERROR or ABORTED, the order being free
   * - abort meets cache lookups or feature reads of the job in flight
     - line requests that the feature cache has accepted are completed, so
       feature reads of the job can still be issued after the abort takes
       effect. A request of another job that joined a fetch of the aborted
       job receives the fetch's data, or its error, as usual
   * - abort meets a job whose index and weight streams were opened before
       the abort, or are being read
     - the streams take no further lines once the abort takes effect. Lines
       taken before it can still be requested, at most 6 of one stream and
       10 of the job. Every line requested returns before the record
   * - abort meets row-pointer reads of the job in flight
     - every row-pointer line requested returns before the record, and a
       later job never takes the data of such a line
   * - abort meets a descriptor fetch of the ring, or a descriptor held for
       a fence
     - the descriptor is not dispatched and RING_HEAD does not move
   * - invalidate requested with jobs in flight
     - dispatch stops, jobs in flight finish with the old cache contents,
       then the tags are cleared and dispatch resumes. No line read before
       the clear is installed after it, so the first request for a line
       after the clear reads memory
   * - register invalidate and descriptor invalidate pending together
     - one clear may serve both
   * - CTRL.port1_enable changes with reads outstanding
     - the change waits for the drain point, and results are unchanged
   * - CTRL.port1_enable is cleared while port 1 holds ARREADY low with
       reads presented or waiting for it
     - the reads committed to port 1 stay there until taken (see Port-1
       enable), STATUS.port1_active falls only after they have returned, and
       every later read goes to port 0
   * - the next job's index stream opens while the current job's stream is
       still running
     - the next stream allocates buffer lines only after the current job's
       last line of that stream has been requested
   * - two picks of one sampled job name the same index or weight line
     - each pick receives the line. The line is read once or more, each
       lookup being a hit, a merge or a miss as timing decides, because a
       line can be released after use and read again within the job
   * - picks of two jobs name the same line
     - each job reads the line for itself, and neither receives the other's
       data or error
   * - a pick-line read returns an error while picks of its job wait on it
     - every pick that joined the read receives the error and fails. Whether
       a later pick of the job on that line joins the failed read or reads
       the line again is free. Picks of other jobs are never affected
   * - pick-line reads of a sampled job meet index-stream reads of the jobs
       before and after it
     - the order on the descriptor port is free. The streams of a sampled
       job are empty, so they hold back no stream of the next job
   * - abort meets a sampled job whose picks are being formed or whose
       pick lines are in flight
     - no pick of the job is formed after the abort takes effect. Picks
       formed before it can still request lines, and every line requested
       returns before the record
   * - a RING_TAIL write completes a pair waiting at RING_HEAD
     - the ring becomes eligible from the next selection, as for any
       RING_TAIL write, and rings of lower priority are dispatched meanwhile
   * - a job with node_count 0, or whose nodes all have degree 0, is
       dispatched while the other jobs in flight wait for index lines
     - it reads only its descriptor (and its row pointers), writes its zero
       rows, and its record follows theirs in dispatch order with status OK
   * - a write error response arrives while later bursts of the job are in
       flight
     - those bursts complete, and no new burst of the job starts
   * - a job's record write and row writes of later jobs
     - records are issued in dispatch order on one AWID, each after the last
       write response of its own rows, and row bursts of later jobs can be
       issued before it. A record is published only on its own OKAY
       response
   * - a register read and a register write outstanding together
     - the order is free. Software that needs order waits for the write
       response
   * - a W1C write and a set event on the same bit
     - the bit stays set
   * - a counter clear and a counter event
     - the counter reads 0 afterwards
   * - a counter increments between the CNT_LO and CNT_HI reads
     - the pair is the value at the CNT_LO read
   * - a reset during traffic
     - all transfers in flight are dropped, with the interconnect and
       memories reset alongside (see Clock and reset)
