======================
Murdo-COE architecture
======================

Murdo-COE runs compiled collective schedules beside a 400 Gb/s RDMA NIC. A
schedule is a dependency graph of sends, receives, reductions, one-sided
transfers and copies. The engine keeps up to 64 schedules loaded, releases an
operation when its dependency counter reaches zero, moves data through a
rendezvous protocol that keeps no state for unexpected messages, and reduces
received data against a local operand as it streams to memory. This document
explains how the design does that. The behaviour at the ports and registers is
specified in the interface specification (``doc/interface.rst``), and this
document does not repeat its formats.

The engine runs on one clock at 533 MHz. The asynchronous reset is released
through a two-flop synchronizer (``mdo_reset_sync``), and every unit gets the
synchronized reset. There are no other clock domains and no clock gates.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 18 15 40 27

   * - Unit
     - Module
     - Job
     - Main storage
   * - Registers
     - ``mdo_csr``
     - AXI4-Lite decode, configuration, status, counters, indirect access to
       the communicator table and the rank map
     - Flops, rank map RAM
   * - Host queue interface
     - ``mdo_hostq``
     - Ring fetch, command execution, handle states, completion writes,
       interrupt coalescing
     - Small FIFOs
   * - Schedule loader
     - ``mdo_loader``
     - Image fetch and checks, block allocation, relocation, table writes,
       in-degree counting
     - Free lists, block maps
   * - Dependency resolver
     - ``mdo_resolver``
     - Startup and resolve steps, counter updates, release
     - Vertex table, counter banks, edge RAM, block links, completion links
   * - Dispatcher
     - ``mdo_dispatch``
     - Ready queues, weighted round-robin, transfer limits, descriptors
     - Operation RAM, ready links
   * - Tag matcher
     - ``mdo_matcher``
     - Posted receives, ordered matching with wildcards
     - Bin RAM, receive link RAM, ordered store
   * - Send protocol engine
     - ``mdo_send``
     - Send slots, SND_RDY, ACK and FIN_ACK, FIN checks
     - Slot RAM, send indexes, send link RAM
   * - Receive protocol engine
     - ``mdo_recv``
     - Receive slots, conflict checks, pieces, FIN
     - Slot RAM, started index
   * - Transport interface
     - ``mdo_xport``
     - Work requests, credits, completions, control demultiplexing,
       timeouts, receive data context
     - Work request table
   * - Operand mover
     - ``mdo_mover``
     - The AXI4 manager, reorder buffer, write engine, copies
     - Reorder buffer
   * - Reduce datapath
     - ``mdo_reduce``
     - Element-wise reduction of one beat per cycle
     - Pipeline flops
   * - Error and abort
     - ``mdo_abort``
     - Error collection, run timeouts, abort drain
     - Flops

The shared blocks are the single-port RAM wrapper (``mdo_ram_sp``), a FIFO
(``mdo_fifo``), a round-robin arbiter (``mdo_rr_arb``), the reset synchronizer
and the hashed index used by both protocol engines.

Data flow
=========

Commands
--------

The host queue interface reads submission entries through the operand mover
and runs them in ring order. A LOAD picks the lowest free handle, sends the
schedule's weight and transfer limit to the dispatcher, and hands the image to
the loader. The ring waits while a LOAD or UNLOAD is in the loader. A RUN goes
to the resolver and the abort unit, and its completion is written when the
resolver reports the run done or the abort unit reports the abort complete.
Completion entries and interrupt messages leave through the mover's write
engine.

Loading
-------

The loader streams the image in reads of up to 2 KB and checks it on the
fly. It allocates vertices in blocks of 16 and edges in blocks of 64 from two
free lists of 1,088 blocks each. The 64 blocks beyond the stated totals
absorb the rounding of up to 64 schedules. A free list needs no
initialization pass, because a counter of never-used blocks hands out fresh
blocks before the stack is read. The loader rewrites every successor index to
a physical vertex number through the block map of the schedule, so the
resolver never translates. A span that runs past the end of an edge block
continues in the next block named by the block link table.

The loader counts in-degrees itself, one edge per cycle, through the
resolver's counter banks. Each increment is acknowledged with a flag that
tells whether the count went from zero to one, and the number of such flags
must equal the vertex count at the end of the load. The image format fixes the
spans to tile the edge array in order, so a span can neither overlap another
nor leave a gap, and the loader checks this with one running sum.

Running
-------

Each counter word holds the live count and the run epoch in which it was last
written, next to the static in-degree. A word whose epoch differs from the
schedule's current epoch reads as its in-degree. A rerun therefore starts in
one cycle by advancing the schedule's 8-bit epoch. Epoch 0 means never
counted, and run epochs go from 1 to 255. Before a RUN at epoch 255 the
resolver asks the loader to rewrite every counter word of the schedule to
in-degree and epoch 0, and then starts the run at epoch 1.

The startup step walks the root span. The resolve step takes a completed
vertex, reads its span and streams its edges at one per cycle. For each
successor it reads the counter, decrements it and writes it back. A counter
that reaches zero releases its vertex. The counters sit in 8 banks
interleaved by the low vertex bits, and every bank gives one read and one
write per cycle, so no successor pattern halves the rate. Up to 8 completions
are in flight in the pipeline. An update that meets an older in-flight update
of the same counter takes the forwarded value.

Completions from every engine join one queue linked through a completion link
RAM with one entry per vertex. It takes an enqueue and a dequeue per cycle and
can never fill, because a vertex completes at most once per run. Each queued
completion carries its epoch and is dropped if the epoch is no longer current.

Dispatch
--------

Released vertices join a ready queue per schedule and class, linked through a
ready link RAM of their own. The classes are SEND, RECV (receives and
reduce receives), RDMA (PUT and GET) and LOCAL (COPY and NOP). For each class
the dispatcher picks a schedule by weighted round-robin among those with
ready work and below their transfer limit, reads the operation RAM once and
offers a complete descriptor to the engine of the class. NOPs complete inside
the dispatcher. The receive engine can hand a descriptor back when it cannot
post it yet. The dispatcher then keeps it at the head of its queue and serves
other schedules meanwhile.

Rendezvous
----------

Every posted send and receive owns a slot. Its 12-bit generation is the
INCARNATION register in the upper 4 bits and a reuse count in the lower 8.
Every message carries the slots and generations that its sender knows, and a
message whose generation does not match its slot is dropped.

The send engine keeps three indexes, all built from the shared hashed index:
unmatched sends by envelope, unmatched sends by communicator and peer (for
wildcard RCV_RDY), and matched sends by peer and receive slot (for FIN
checks). Sends with the same key share one index entry, which holds the head
and tail of a doubly linked list of send slots in a per-slot link RAM. Any
number of sends to one peer with one tag therefore takes a single entry. The
receive engine keeps an index of started receives by peer, send slot and
generation. The hashed index uses two hash choices into 4-way sets, is at
most half full at 4,096 keys, and has a small stash. An insert never waits
and a check is never skipped. An insert that still finds no room aborts the
owning schedule.

The receive engine checks an arriving SND_RDY or ACK against the started
index and against messages still in its own pipeline before it asks the
matcher for a decision. Only a message that passes issues a decision that
removes a receive. SND_RDY and ACK from one peer reach the matcher in arrival
order.

Inbound control processing never waits for the transmit path. Every reply
or announcement becomes slot-indexed pending work, one entry per slot and
message type, which the transport interface drains when it has control
credit. Pending SND_RDY and ACK of a send are cancelled when its FIN arrives,
and a pending RCV_RDY of a receive is cancelled when its transfer starts, so
an announcement that leaves late cannot get a send matched twice. The full
message rules are in the interface specification.

Matching
--------

The matcher gives each posted receive a 24-bit sequence number per
communicator. Receives with a specific source and tag go into hashed bins.
The bin table has two banks of 1,024 sets of 4 ways, indexed by two different
hashes of the envelope, and a new envelope goes to the emptier of its two
sets. A way holds one envelope and the head and tail of a FIFO of receives
with that envelope, linked through a per-slot link RAM. Wildcard receives,
and exact receives whose two sets are full, go into a 512-entry store kept in
posting order. A post appends at the tail and a removal closes the gap, so
the oldest matching entry is a priority encode of 512 compares.

A decision takes the head of the exact envelope's FIFO and the oldest
matching store entry, and the lower sequence number wins. The winner is
removed in the same decision. Each communicator's sequence space is split
into four quarters with a count of live receives in each, which keeps the
comparison unambiguous across wrap. A receive that cannot be posted, because
its next quarter still holds live receives or the store is full, goes back
to the dispatcher, and posts of other schedules carry on. A post is handed
back only when its sequence number would open a quarter that still holds live
receives, so every live number stays within the last 2^24 issued.

Posts, matches and removals share one issue slot every 4 cycles, taken in
turn, and each takes effect in the order it was accepted. Its result comes 5
cycles after acceptance. Every RAM access of one operation falls within
pipeline stages 2 to 5, so two operations never meet on a single-port RAM,
and each operation reads what the previous one wrote. Receives are doubly
linked, so a removal from the head, middle or tail of a FIFO takes one issue
slot. A removal of a slot that is not posted is ignored.

Transport interface
-------------------

The transport interface builds SEND_INLINE, RDMA_READ and RDMA_WRITE work
requests. Its 256-entry work request table records the owner, schedule and
context of each request, and the entry number is the tag. The table is split
into a control pool of 64 tags and a bulk pool of 192, and the credit count of
each class is capped at its pool size, so bulk reads can never starve control
messages. Control requests go ahead of bulk ones.

Completions are accepted every cycle and routed to the receive engine, the
one-sided path or the credit pool. A background sweep ages every entry. An
entry older than the timeout reports a timeout to its owner and becomes an
orphan. Its data beats and completion are discarded when they arrive, and only
that completion frees the tag and returns the credit.

Incoming control messages are split by type into a send inbox (RCV_RDY, FIN)
and a receive inbox (SND_RDY, ACK, FIN_ACK). Both drain in bounded time.

Data movement
-------------

The operand mover owns ``m_axi``. Every read has a 2 KB chunk of the reorder
buffer, and the chunk number is its ARID. The buffer holds 64 chunks (128 KB),
so 64 reads can be in flight, and a read is issued only when its chunk is
free. Streaming clients (ring fetch, loader, copies) get their data in request
order. The reduce datapath instead reads a chunk by number and beat, gated by
the count of beats that have arrived in it. The buffer accepts one read beat
and supplies one operand beat every cycle. Writes use up to 64 outstanding
bursts, each tracked by its AWID, so the mover can tell a client when all its
writes have their responses.

A receive moves its data in pieces that never cross a 2 KB boundary of the
local buffer, one RDMA read each. A plain receive writes each response as one
write burst, which works because a response arrives contiguously. A reduce
receive reserves a chunk and issues the operand read of each piece before the
piece's RDMA read. It may prefetch the operands of its first 8 pieces when it
is posted, and prefetching receives together hold at most 32 chunks, half of
the buffer. A received beat whose operand is still missing stalls the receive
stream for at most the memory latency, because that read is already in
flight. Receive data has priority on the write channel, and the channel
switches between clients only at burst boundaries.

With 640 cycles of memory latency, 64 reads of 1 KB would supply at most 512
beats every 648 cycles, about 0.79 beats per cycle. Chunks of 2 KB double the
window to 1,024 beats, which leaves margin for the transport's own latency and
for the time data spends in the buffer.

Reduce datapath
---------------

The datapath takes one beat per cycle in every format, has a fixed latency
and never stalls. A ``user`` field travels beside the data so the mover can
match each result to its piece. COE-A converts every element to FP32,
computes in FP32 and converts back, with the saturating option for FP8. A
lane may be narrower than a full FP32 unit only if it is bit-exact to the
FP32 computation for every input pair of its format. A 32-bit add takes about
1.1 ns at the slow corner and a 16x16 multiply about 1.5 ns, so every FP32
adder and the FP64 multiplier built from 16x16 partial products span several
pipeline stages.

RAMs
====

Every RAM sits behind ``mdo_ram_sp``, which has one port, a registered read of
one cycle and whole-word writes, because the ASAP7 macros are single-port
without a write mask. A table that needs a read and a write in one cycle is
built from single-port RAMs, either as two copies with a live-value table or
by banking or doubling the word. Small tables are flops. No RAM content is
relied on after reset. Tables whose entries carry a valid bit are cleared by
a pass of up to 4,096 cycles after reset, and STATUS.READY waits for it.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Table
     - Unit
     - Entries and access
   * - Vertex table
     - Resolver
     - One per physical vertex (schedule, edge start, edge count)
   * - Counter banks
     - Resolver
     - 8 banks by low vertex bits, one read and one write per bank per cycle
   * - Edge RAM
     - Resolver
     - One per physical edge, a physical vertex number each
   * - Block link table
     - Resolver
     - Next edge block of each edge block, read one cycle ahead
   * - Completion link RAM
     - Resolver
     - One per physical vertex, one enqueue and one dequeue per cycle
   * - Ready link RAM
     - Dispatcher
     - One per physical vertex, one enqueue and one dequeue per cycle
   * - Operation RAM
     - Dispatcher
     - One operation record per physical vertex
   * - Bin RAM
     - Matcher
     - Two banks of 1,024 sets of 4 ways
   * - Receive link RAM
     - Matcher
     - One per receive slot
   * - Ordered store
     - Matcher
     - 512 entries in flops
   * - Slot RAMs
     - Send and receive engines
     - 4,096 slots each
   * - Hashed indexes
     - Send and receive engines
     - Two hash choices, 4-way sets, stash
   * - Send link RAM
     - Send engine
     - One per send slot, doubly linked
   * - Work request table
     - Transport interface
     - 256 entries
   * - Reorder buffer
     - Operand mover
     - 64 chunks of 16 beats
   * - Rank map
     - Registers
     - 16,384 peer numbers

Flow control
============

Every internal valid and ready pair follows the AXI stream rules. A port
marked valid-only in the next section has no ready, and its receiver must take
a transfer in every cycle. Valid-only ports are used where the receiver can
always absorb the event, for example releases into the ready queues and
completions into the linked completion queue.

The transport interface sends nothing without a credit of the request's
class. The mover issues a read only with its chunk reserved, so read data is
never back-pressured. The dispatcher hands out a descriptor only to an engine
that has a free slot, and never to a schedule at its transfer limit.

Errors and abort
================

An AXI error response, a transport error completion, a work request timeout, a
run timeout, a full hashed index, a truncated receive or a host ABORT aborts
only the schedule that owns it. Each engine reports the first error of a
schedule to the abort unit. The abort unit raises the schedule's bit of
``abt_aborting``, and every unit reacts.

* The dispatcher empties the schedule's ready queues and hands out nothing
  more for it.
* The resolver stops a walk of the schedule at the next edge and drops its
  queued completions.
* The protocol engines free its idle slots. Slots with transfers in flight
  are freed once their work requests, AXI transactions and owed messages have
  drained, without waiting for FIN or FIN_ACK, and their generations advance.
* The transport interface drops the schedule's received beats. Its timed-out
  entries stay as orphans until their completions arrive.
* The mover frees chunks reserved for pieces whose RDMA read was never issued
  at once, and the others when their read completes.

Each unit drives a ``busy`` bit per schedule while it holds anything of that
schedule, including queued completions and handed-out descriptors. The abort
completes in the cycle in which all ``busy`` bits of the schedule are low.
The abort unit then reports the error, and the schedule's outstanding-transfer
count is cleared. The handle stays loaded and can be rerun. An UNLOAD waits
for the same condition.

Ring traffic belongs to no schedule. An error on it stops the host queue
interface and raises the fatal status.

Deadlock freedom
================

The design avoids deadlock by construction.

* Control messages have their own streams, their own credits and their own
  tag pool, and control work requests go ahead of bulk ones. Control traffic
  never waits behind bulk traffic.
* Inbound control processing only updates slot state and records pending
  work. It never waits on a resource that the transmit path holds.
* Hashed inserts never wait. A full index aborts the owning schedule.
* The ready queues and the completion queue are linked through per-vertex
  storage and cannot fill.
* No post waits in a path that schedules share. A receive that cannot be
  posted goes back to the dispatcher.
* Every read has its reorder-buffer space before it is issued, so read data
  never waits.
* A reduce piece issues its RDMA read only after its operand read, so a stall
  of the receive stream is bounded by the memory latency.
* A receive response is contiguous, so a write burst never waits for a beat
  that sits behind another response.
* An abort frees slots without waiting for the peer, so it completes even if
  the peer has already freed its side.

Internal interfaces
===================

Signals are named after the unit that drives them (``hq``, ``ldr``, ``rsv``,
``dsp``, ``mat``, ``snd``, ``rcv``, ``xp``, ``mov``, ``red``, ``abt``,
``csr``). ``engine_ready`` is the AND of the ``init_done`` outputs of the
send engine, the receive engine, the matcher and the transport interface.
``*_busy[s]`` is high while a unit holds anything of schedule s.
``abt_aborting[s]`` is high from the first error of schedule s until its abort
completes, and falls in the cycle of ``abt_done_valid`` for s.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 52

   * - Interface
     - From, to
     - Handshake
     - Meaning
   * - ``hq_rd_req``, ``ldr_rd_req``, ``mov_*_rd``
     - hostq, loader to mover
     - valid, ready
     - Read of 1 to 2,048 bytes at a 128-byte aligned address, never
       crossing a 2 KB boundary. Data returns in request order, one beat per
       128 bytes rounded up, with last on the final beat and error on every
       beat of a request that had a failing response.
   * - ``hq_wr_req``, ``hq_wr``, ``mov_hq_wr_done``
     - hostq to mover
     - valid, ready. Done is valid-only.
     - A request (aligned address, at most 2,048 bytes, no 2 KB crossing),
       then its beats with strobes and last. One done pulse per request in
       request order, with error if the response was not OKAY.
   * - ``hq_load``, ``ldr_load_done``
     - hostq, loader
     - valid, ready. Done is valid-only.
     - Load an image into a handle. Done carries the error code and detail.
   * - ``hq_unload``, ``ldr_unload_done``
     - hostq, loader
     - valid, ready. Done is valid-only.
     - Free a handle's blocks. Done when they are free.
   * - ``hq_sched_cfg``
     - hostq to dispatcher
     - valid-only
     - Weight (0 means 1) and transfer limit (0 means 4,096) of a handle,
       sent before its load starts
   * - ``ldr_sched_wr``, ``ldr_vtx_wr``, ``ldr_link_wr``, ``ldr_cnt_wr``
     - loader to resolver
     - valid under ``rsv_ldr_ready``
     - At most one of these per cycle. ``sched_wr`` sets a handle's vertex
       count and root span and its epoch to 0. ``vtx_wr`` writes a vertex
       (schedule, physical edge start, edge count) and sets its counter to
       in-degree 0 and epoch 0. ``link_wr`` sets the next edge block of a
       block. ``cnt_wr`` rewrites a counter to its in-degree with epoch 0.
   * - ``ldr_edge_wr``, ``ldr_indeg``, ``rsv_indeg_ack``
     - loader, resolver
     - valid under ``rsv_ldr_ready``. Ack is valid-only.
     - May come together with each other and with none of the writes above.
       ``edge_wr`` writes one physical edge. ``indeg`` adds one to the
       in-degree of a physical vertex, and each produces exactly one ack, in
       order, with ``first`` set when the in-degree went from 0 to 1.
   * - ``rsv_rewrite``, ``ldr_rewrite_done``
     - resolver, loader
     - valid, ready. Done is valid-only.
     - Epoch wrap. The idle loader rewrites every counter of the schedule
       and then pulses done.
   * - ``ldr_op_wr``
     - loader to dispatcher
     - valid, ready
     - Operation record of a physical vertex, with peer and absolute
       addresses resolved
   * - ``hq_run``, ``rsv_run_done``
     - hostq to resolver and abort unit
     - valid, ready. Done is valid-only.
     - Start a run. Done when the completed count reaches the vertex count.
       An aborted run has no done.
   * - ``hq_abort``
     - hostq to abort unit
     - valid-only
     - Host abort of a running handle
   * - ``rsv_release``
     - resolver to dispatcher
     - valid-only
     - At most one released vertex per cycle
   * - ``dsp_snd``, ``dsp_rcv``, ``dsp_rdma``, ``dsp_local``
     - dispatcher to engines
     - valid, ready
     - Descriptor of a SEND, a receive, a PUT or GET, or a COPY, with the
       fields of ``mdo_msg.vh`` (``MDO_DSC_*``). It carries the local rank of
       the operation's communicator, which the engines put into the rank
       fields of their control messages. A transfer is outstanding from
       hand-out until its completion is taken or it is handed back.
   * - ``rcv_back``
     - receive engine to dispatcher
     - valid-only
     - A receive descriptor handed back because it could not be posted
   * - ``dsp_cpl``, ``snd_cpl``, ``rcv_cpl``, ``xp_cpl``, ``mov_cpl``
     - engines to resolver
     - valid, ready
     - Completed vertex (schedule, physical vertex)
   * - ``rsv_cpl_taken``
     - resolver to dispatcher
     - valid-only
     - One pulse per completion taken from the send, receive, transport and
       mover ports, which lowers the schedule's outstanding count
   * - ``rcv_post``, ``rcv_match``, ``rcv_unpost``, ``mat_*``
     - receive engine, matcher
     - valid, ready. Results are valid-only.
     - Post a receive, ask for a decision on an envelope, remove a receive
   * - ``xp_snd_msg``, ``xp_rcv_msg``
     - transport interface to engines
     - valid, ready
     - Incoming control messages with the source peer
   * - ``snd_ctl``, ``rcv_ctl``
     - engines to transport interface
     - valid, ready
     - Outgoing control messages with peer and schedule
   * - ``rcv_rd``, ``xp_rcv_rd_done``
     - receive engine, transport interface
     - valid, ready. Done is valid-only.
     - One RDMA read piece with its reduce context, and its completion.
       The completion carries a forwarded flag, which is 1 when the
       response's beats went to the mover and 0 when they were dropped or
       never came. It also names the chunk of a reduce piece, which the
       receive engine releases when the flag is 0.
   * - ``rcv_chunk``, ``rcv_chunk_free``
     - receive engine, mover
     - valid, ready. Free is valid-only.
     - Reserve a chunk and read an operand into it, release a chunk
   * - ``xp_rxd``, ``mov_wdone``
     - transport interface, mover
     - valid, ready. Done is valid-only.
     - Received beats of live requests with their context (local address,
       bytes, schedule, owner, slot or tag, reduce, chunk, format, operator,
       saturate). The mover writes each response as one burst and reports
       its write response.
   * - ``mov_red``, ``red_out``
     - mover, reduce datapath
     - valid-only
     - Operand and received beat in, result out after a fixed latency
   * - ``snd_abort``, ``rcv_abort``, ``xp_abort``, ``mov_abort``
     - engines to abort unit
     - valid-only
     - Error of a schedule. The first error of a schedule wins.
   * - ``abt_done``
     - abort unit to hostq
     - valid-only
     - Abort of a schedule complete, with its error

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Target
   * - Clock
     - 533 MHz at the ASAP7 slow corner (1.876 ns)
   * - Reduce on receive
     - At least 0.9 beats per cycle over a 256 KiB segment with 640 cycles
       of memory latency and the transport offering one beat per cycle (BF16
       on COE-A, FP64 on COE-H)
   * - Matcher
     - One decision every 4 cycles and at most 24 cycles from header to
       decision, with 4,096 posted receives over 64 communicators, 10% of
       them wildcards
   * - Resolver
     - A vertex with n successors releases them within n + 8 cycles, and
       at least 0.8 counter updates per cycle with 8 schedules active
   * - Capacity
     - 64 schedules, 16,384 operations and 65,536 edges in all, 4,096 send
       and 4,096 receive slots, 64 communicators, 16,384 rank map entries
