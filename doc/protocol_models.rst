===============
Protocol Models
===============

The feature cache's MSHR merging and fills and the reorder buffer's write and retire are checked by two Murphi models in ``dv/protocol/``. Each is explored exhaustively by rumur at the smallest size at which requests collide. ``make model`` runs both through ``dv/protocol/run_models.sh``, outside CI. The script fails if rumur or the C compiler is missing, if a model does not translate or compile, if a model reports an error, a failed cover point or a liveness failure, or if a model runs past 300 s. It prints the state count and verdict of each model.

Message model
-------------

``abx_cache_msg.m`` treats the bank as one atomic agent and checks the messages that pass between gather issue, the bank, the MSHRs, the AXI ID table, memory and the reorder buffer. Gather issue allocates reorder entries in CSR order and sends lookups into a two-entry bank queue. A lookup hits, merges, allocates an MSHR or becomes a non-allocating read. Memory returns any outstanding read, in any order across IDs, with OKAY or SLVERR. A fill installs the line on OKAY only and then delivers to its targets one at a time, each delivery being its own message. Every job ends with a marker, and a job can be ended early by the closing marker of an abort while its reads are in flight. A message that the receiving state does not expect (a fill for an MSHR that is not waiting, a second fill, a write to an entry that is not waiting, a read on a busy ID) is an error.

Pipeline model
--------------

``abx_cache_pipe.m`` advances one bank by one clock cycle per rule. Every update is computed from the state at the start of the cycle and takes effect at its end. The four stages are the lookup (stage 1), the hit, merge or miss decision with forwarding (stage 2), the data read or read issue (stage 3) and the reorder write of a hit (stage 4). Beside them run the fill engine, the AXI ID table of both ports, in-order retire and the invalidate. Each cycle chooses whether a new request arrives and for which line, and whether one outstanding read returns, with OKAY or SLVERR. The request stream has no end, so the state records only what is in flight.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Item
     - Message model
     - Pipeline model
   * - lines (one bank, one set)
     - 2, no replacement
     - 2 in one way, so every fill replaces the other line
   * - MSHRs, targets each
     - 2, 2
     - 2, 2
   * - reorder entries
     - 4
     - 4
   * - feature ports, IDs per port
     - 2, 1
     - 2, 1
   * - requests
     - 2 jobs of up to 3 requests and a marker each
     - unbounded stream
   * - read errors
     - at most one SLVERR per run
     - any return may be SLVERR
   * - invalidate
     - not modelled
     - any number, one pending at a time

MSHR fills use port 0 (bank 0) and non-allocating reads use the port given by entry parity, so port 0 carries both kinds.

What the models leave out
-------------------------

The models leave out the data itself (a line is represented by its address, a version that changes at every invalidate and a bad flag for error data). They also leave out more than one bank and the 8 by 8 switch, the per-bank output queues and the port's priority at a reorder bank (stage 4 and a fill delivery may both write in one cycle), retire of more than one entry per cycle and the 128-byte limit, and the bypass flag. Way choice and pseudo-LRU are left out because the pipeline model's set has one way, so the victim is always that way. DECERR is not modelled apart from SLVERR because both take the same path. The message model has no invalidate and no pipeline timing. The pipeline model has no job boundaries and no abort, and its retire order follows from the head pointer and is not checked separately. Job failure after the reorder buffer (dropping later nodes of a failed job) is outside both.

Checked rules
-------------

.. list-table::
   :header-rows: 1

   * - Rule
     - Model
     - Kind
     - Design review finding
   * - one live MSHR per line
     - both
     - invariant
     - DR-4
   * - one writer per reorder entry (no second write, no write to a free or marker entry)
     - both
     - assertion, and in the pipeline an invariant that each waiting entry is held in exactly one place
     - DR-4
   * - every target receives the line it asked for, of the current version
     - both
     - assertion at the reorder write
     - DR-4
   * - a line answered with an error is never delivered as good, and a hit never delivers poison
     - both
     - assertion at the reorder write
     - DR-2
   * - an errored fill is never installed
     - message
     - invariant
     - DR-2
   * - a request looked up after an errored fill does not receive the poisoned line
     - message
     - assertion at the reorder write
     - DR-2
   * - a lookup waits only for an AXI ID, never for an MSHR or a target slot
     - message
     - invariant
     - DR-6
   * - no fill or return for an MSHR that is not waiting, no second fill
     - both
     - assertion
     - DR-4
   * - a read is issued only on a free ID
     - both
     - assertion
     - DR-6
   * - retire in CSR order, and a job's marker retires after all its entries
     - message
     - assertion at retire
     -
   * - drained at the end: no lookup, MSHR, read or write left after the last marker retires
     - message
     - invariant
     - DR-1
   * - no read outstanding when the invalidate clears the tags
     - pipeline
     - assertion
     -
   * - every request retires (from every reachable state a state with nothing in flight is reachable)
     - both
     - liveness, and no state without an enabled rule
     - DR-4, DR-6

Cover points in both models must be reached, or the run fails. They include a stale miss forwarded to a merge, a stale merge forwarded to a hit, a stale merge after an errored fill, a target list filled since the lookup, a non-allocating read on a full target list and with no free MSHR, a fill held by a hit on its victim way, a release held by a lookup that saw the MSHR, stage 3 waiting for an ID, an invalidate waiting for cache requests, returns out of order and an abort with reads in flight.

Results
-------

Both models were run by ``dv/protocol/run_models.sh`` with rumur 2025.02.02, two verifier threads and ``cc -O2 -mcx16``.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time
     - Verdict
   * - ``abx_cache_msg``
     - 165,522
     - 3 s
     - no error, all covers reached, liveness holds
   * - ``abx_cache_pipe``
     - 402,648
     - 114 s
     - no error, all covers reached, liveness holds

Most of the pipeline model's time goes to rumur's liveness pass. With two IDs per port the pipeline model did not finish its liveness pass within 300 s, so each port has one ID.

Deliberate faults
-----------------

Each fault below was applied to a copy of a model, never to the model itself, and the copy was run in the same way. All faults but two were caught.

.. list-table::
   :header-rows: 1

   * - Fault
     - Model
     - Caught by
   * - errored fill writes tag and data
     - pipeline
     - poisoned line delivered as good
   * - errored fill writes tag and data
     - message
     - errored fill never installed (and, with that invariant removed, poisoned line delivered as good)
   * - stage 2 decides on the stage-1 result without forwarding
     - pipeline
     - one live MSHR per line
   * - stale full target list treated as a merge with no target added
     - pipeline
     - one writer per entry (the entry is held nowhere)
   * - fill replaces the victim way while a hit on it is in stage 2
     - pipeline
     - target received another line
   * - invalidate clears the tags without waiting for MSHRs and entries
     - pipeline
     - target received stale data
   * - stage 3 issues without a free ID
     - pipeline
     - read issued without a free ID
   * - retire frees an entry that is still waiting
     - pipeline
     - reorder entry written twice or while free
   * - errored MSHR never released
     - message
     - drained at the end
   * - lookup merges into an MSHR that is delivering
     - message
     - request after an errored fill did not read again
   * - miss with no free MSHR waits for one
     - message
     - lookup waits only for an AXI ID
   * - full target list overwrites the last target instead of a non-allocating read
     - message
     - no enabled rule (the overwritten entry never retires)
   * - retire takes any written entry
     - message
     - retire out of CSR order
   * - a return does not free its ID
     - message
     - second fill for one MSHR
   * - abort drops the job's waiting entries
     - message
     - drained at the end
   * - release ignores a stage-2 lookup that saw the MSHR
     - pipeline
     - not caught (see below)
   * - errored MSHR never released
     - pipeline
     - not decided (the leaked MSHRs grow the state space past 5 million states, and the run was stopped at 900 s)

A fault that breaks only liveness is decided by the pipeline model no sooner than its whole state space is explored, and such a fault can enlarge that space beyond the time limit. The release rule is not needed in this pipeline. Stage 2 checks the state of the MSHR it saw, and only stage 2 allocates, so an MSHR cannot be released and allocated again while a lookup that saw it waits in stage 2. The rule is kept in the architecture because it costs little and protects a stage 2 that trusts the MSHR number it was given.

Decided rules
-------------

The cases below are not settled by the description of the cache alone. The models implement the decisions given here, and the Abbeyleix-GNN Interface Specification (Concurrent requests) and the Abbeyleix-GNN Architecture (Feature cache) state them.

.. list-table::
   :header-rows: 1

   * - Case
     - Decision
   * - owner of a line
     - An MSHR owns its line from allocation until its fill is written. From then on a lookup hits (OKAY fill) or misses and may allocate a second MSHR for the line (errored fill) while the first still delivers.
   * - merge window
     - A lookup merges while the MSHR waits for its read or holds fill data not yet written. A lookup that saw the MSHR and reaches stage 2 after the fill write hits (OKAY) or replays from stage 1 (error).
   * - full target list
     - A lookup that sees the list full in stage 1 becomes a non-allocating read. A lookup whose list filled between stage 1 and stage 2 replays once from stage 1, and the replay has priority over a new request.
   * - no free MSHR
     - An MSHR that is still delivering is not free. A miss with every MSHR busy becomes a non-allocating read.
   * - lookup waits
     - Stage 3 waits when its read has no free ID on its port. Stages 1 and 2 hold and stage 4 drains. Nothing else in the model stops a lookup.
   * - lookup timing
     - A request reads the tags and MSHR table in the cycle it leaves stage 1, and stage 2 forwards every update written in that cycle.
   * - fill order
     - One fill at a time per bank, lowest MSHR number first. The fill writes data and tag in one cycle and delivers one target per cycle after it, in merge order.
   * - fill and hit
     - The fill write waits while stage 3 holds a hit (the data array has one port) or stage 2 holds a lookup that hits the victim way. While it waits, stage 1 accepts no new request, so the wait ends within two cycles.
   * - release
     - After the last target is sent and no stage-2 lookup recorded the MSHR.
   * - poison
     - The data array holds no poison bit, so a hit is always good. Poison comes only from a read answered with an error.
   * - read return
     - A return frees its ID at the end of the cycle, and the ID can be taken from the next cycle on.
   * - invalidate
     - Stage 1 accepts no cache request from the invalidate request on. The tags are cleared once every stage is empty, every MSHR is idle and every reorder entry of a cache job has retired, and no read is outstanding then.
   * - abort
     - The bank finishes every lookup it has accepted. Entries of the aborted job keep their reads, receive their data and retire in order before the closing marker.
   * - stale miss meeting a fill
     - It cannot occur. A fill always belongs to an MSHR that stage 1 sees, so the case is the stale merge that becomes a hit.
