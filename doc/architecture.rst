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
     - Vertex table, counter banks, edge RAM, block links, completion queue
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
and the hashed index used by both protocol engines. No unit instantiates
``mdo_rr_arb`` at present. It grants, combinationally, the first requester
after the last granted index, wrapping. The last index takes the grant at a
clock edge with ``arb_advance`` and a valid grant, and reset sets it to N - 1.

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
A run done that arrives while the schedule's ``abt_aborting`` bit is high is
ignored, and the abort end closes the run, which counts as aborted and not as
finished. This happens when an error is taken in the cycle in which the
resolver counts the last vertex. The handle stays RUNNING until the drain
ends, so a rerun cannot start on a schedule that is still aborting.

The host queue interface counts every command, completion and run end in
the cycle after it happens, from a register, because those events come late
in the cycle from other units and the counters sit in the registers unit.
SQ_HEAD and CQ_TAIL are shown through a register of their own, so a count and
the ring index it belongs to move in the same cycle.

A handle leaves RUNNING only when its run's completion is selected for the
completion writer, which can be some cycles after the run ends. A RUN or
UNLOAD of a handle whose run has ended waits in the executor until then, so
it finds the handle LOADED, as an ABORT taken just before it did.

Completion entries and interrupt messages leave through the mover's write
engine, and the mover reports their responses in request order. The
interrupt count and timer restart in the cycle a message falls due, and the
message is owed until the writer can start it, so a completion that CQ_TAIL
passes in the meantime counts toward the next message. Owed messages go
ahead of completion entries, and several messages can await their write
responses at once. The writer tracks five writes awaiting responses, of
which entries may take four, so the fifth is kept for a message. Without it,
four entry writes at a 640-cycle host memory held a timer message back until
the first of their responses returned.

A completion is selected into the writer's input register only while that
register is empty, and the writer compares the ring's head in the cycle
before it uses the result. Both keep the writer's late inputs off the handle
table. The writer is busy for two cycles after it starts an entry, so neither
costs a cycle between entries.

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

The resolver takes one completion per cycle from the engines' ports through a
round-robin arbiter, and reads each from the vertex table as it arrives. A
vertex with successors puts its span into the completion queue, which feeds
the walker. A vertex without successors, and a stale or aborted completion,
ends at the span stage, so it never waits behind a long walk. The root span
of a starting run takes the same path without the table read.

Every array in this path follows the array rule of the timing section, so a
completion passes through the stages below. The arbiter loads the vertex
table's input flops straight from the port, so the table is read in the
cycle after the completion is accepted. The walker puts a span's first edge
into the edge RAM's input flops in the cycle in which it loads the span, and
a span that enters its block at the last edge takes the next block's address
straight from the link read, so neither case costs a cycle. A bank write
leaves from flops one cycle after its update, so an update forwards from the
three updates ahead of it. The release leaves the update stage without a
register of its own, and the dispatcher loads it into the input flops of its
kind RAM. Cycles are counted from the cycle in which the completion is
accepted (0).

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Cycle
     - Stage
     - Work
   * - 0
     - Arrival
     - The arbiter takes the completion, notes its schedule's epoch and
       loads the vertex table's input flops.
   * - 1
     - Vertex read
     - The vertex table is read from its input flops. The root span of a
       starting run is read from the schedule table.
   * - 2
     - Vertex data
     - The vertex entry is registered. The schedule table is read for the
       completion's schedule, and the drop, count and run-end decisions and
       the root span are registered.
   * - 3
     - Span
     - Stale and aborted completions are dropped and the vertex is counted.
       The walker loads the span, or the span joins the completion queue,
       and the first edge address is registered.
   * - 4
     - Edge read
     - The edge RAM is read from its input flops.
   * - 5
     - Edge data
     - The successor is registered.
   * - 6
     - A
     - The live-value table picks the copy, and the bank inputs are
       registered.
   * - 7
     - R
     - The bank is read from its input flops.
   * - 8
     - D
     - Both copies' read data are registered.
   * - 9
     - C
     - The copy, bank and forwarded word are selected, the counter is
       decremented, the write is registered and the release goes out.

The schedule table is read in cycle 2, a cycle ahead of the span stage, so
that the span stage and the walker start from flops. A write of the same
schedule's entry in cycle 2 (a run start, a completion counted in cycle 2, an
epoch rewrite or a load) is forwarded into the registered values, so they
always equal a read of the table in cycle 3. The root span is read in cycle 1
and registered twice, with the writes of cycles 1 and 2 forwarded, because
synthesis moves a single register behind a table read to the read address.
The ``abt_aborting`` bit of the schedule is taken from the port in cycle 2,
so it is still registered once.

The walker issues the edges of a span one per cycle, so the last of n
successors is released in cycle n + 8, which meets the budget with no cycle
to spare. Each of the three arrays in the chain (the vertex table, the edge
RAM and a counter bank) takes three cycles from the cycle that loads its
input flops to the cycle whose logic uses its data, so the first successor
is updated in cycle 9. A registered release would leave in cycle 10, and the
last of n successors in cycle n + 9.

A loader write of the vertex table takes the table for a cycle, and the root
walk of a starting run goes ahead of completions. A completion that meets
either waits in a four-entry arrival buffer and is read in the next free
cycle, and the completion ports are held only while the buffer is full.

The completion queue is a circular FIFO with one span slot per physical
vertex, in two RAM banks by the low slot bit. It cannot fill, because a
vertex has at most one span queued, and a schedule whose root span is queued
has no vertex span queued. Consecutive writes and consecutive reads
alternate banks. A read that meets a write of its bank waits one cycle,
after which the two are in different banks. The walker takes spans from an
eight-entry head buffer in flops, which the RAM refills four cycles after
each read is issued, or takes the incoming span directly when the queue is
empty. The head slot is also kept in a flop copy, so the walker checks a
queued span from a register and never waits for the span stage. Each span
carries the run epoch of its completion. The walker drops a queued span when
it loads it if the schedule is aborting, no longer running or in another
epoch. The drain counts keep an abort from completing while a span of its
schedule is queued, so only the aborting case is expected, and the other two
checks guard against a fault in those counts. The drain counts are updated
from registered pushes and pops, and a registered push shows its schedule
busy until its count does, so the resolver's ``busy`` output still lags its
work by at most one register.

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

The weighted round-robin of each class (the dispatcher keeps COPY and NOP
as separate kinds) works in rounds of credits, as the specification's
Dispatch order gives it. Each schedule has a credit per kind, loaded with
its weight when a round starts. A pick takes the first schedule after the
last one picked that is ready, has no pop in flight in that kind and has
credit, and charges it one credit. A round starts only when no ready
schedule has credit left, busy or not, so a schedule of large weight whose
pop is in flight holds its share, and the kind waits for it rather than
serve schedules that have spent their credit.

A scan over 64 schedules and the choice of a kind do not fit one cycle
together, so each kind keeps a registered candidate for the next cycle. The
candidate stage (PC) computes it twice from flops, once as if this cycle's
candidate is taken, starting after it with it marked busy and its credit
spent, and once as if it is not. The pick of the cycle then only selects
between the two. Each scan finds the first set bit above the last pick, and
else the first set bit, with two parallel prefix ORs. The candidate stage
sees an append in R3 as queued and a pop leaving P3 as free, so a queue is
offered from the first cycle in which the pick may take it, and never while
it is busy or empty. The queues of R3 and P3 are decoded into one-hot kind
and schedule flops as those stages are loaded. A transfer pick sets a flag
of its schedule as it enters P1, and so does a pick from a hand-back stack,
so the candidate stage, the limit and the stacks take them through a gate
or two. The pick (P0) checks
the candidate against the flags of its own cycle (aborting, under the
limit, a hand-back in its first stage) and drops it for a cycle if it
fails, because a pick in another kind can take a schedule's last place
under its limit. The flags of each kind form one mask over the schedules,
so the check is a single reduction of the one-hot candidate.

The pick drives only the candidate flops of its kind. The credit charge of
a pick, or the reload that opens a round, is applied in the next cycle from
copies of the candidate, its round flag and the weights, which are
registered in every cycle. The scans of that cycle see the credits with the
charge applied, so the order of picks is the same as with a charge in the
cycle of the pick.

A pop passes through five stages after the candidate, and every RAM in
them takes its address, write data and enables from flops and has its read
data registered before any logic uses it.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - PC
     - Form the candidate of each kind from flags held in flops
       (non-empty, pop in flight, aborting, under the limit, credit).
   * - P0
     - Choose the kind from the candidates that pass their checks and have
       room in their output buffer, and charge the credit. Each kind counts
       the places of its output buffer taken by picks from P0 to P4 and by
       waiting descriptors, so the room check reads one counter.
   * - P1
     - Read the head and tail of the queue from flops, decide whether the
       head is also the tail, and load the address flops of the link and
       operation RAMs.
   * - P2
     - Read the link RAM and the operation RAM at the head.
   * - P3
     - Register both read words.
   * - P4
     - Write the new head, or mark the queue empty, and push the descriptor
       into the output buffer of its class.

Every RAM of the dispatcher is split into groups of macros, and each group
has its own enable, write enable, address and write data flops, so that a
flop drives the macros of one group only and can be placed beside them. The
operation RAM has 17 groups of 1,024 words (4 macros each), and the two
copies of the kind table and the hand-back link RAM have 9 groups of 2,048
words (one macro each, the last holding 1,024 words). The ready link RAM
has 17 groups of 1,024 words (8 macros). Each of its groups has its own
read enable and read address flops, loaded in P1, and its own write enable,
write address and write data flops, loaded in R3. The group flops are the
RAM's port flops, so the split adds no cycle to a pop, a release or a loader
write. Every copy takes only the accesses of its own group, which keeps
synthesis from merging the copies into one flop. The group of each read is
registered as the RAM takes the read, and selects that group's word in the
next cycle. For the ready link RAM, the bound checker asserts that exactly
the group being accessed is enabled and that its copies hold the head
address of P2, or the tail and entry of the append from R3. A second
checker, bound to every single-port RAM of the dispatcher, compares each
read with a shadow of the whole RAM.

A pick is counted against its schedule's limit in P1. A completion from the
resolver is counted a cycle after it arrives, so the port does not reach the
limit compare, and the delay only holds the freed place back for a cycle.
Each schedule keeps two room flags, for one and for two more transfers. The
flags of the next cycle are found by comparing the room left under the
limit with each step that the cycle's pick, completion, hand-back and
dropped pick can make, from three down to one up, and the events only
choose among the results. A pop is checked against its schedule's run
number in P3 rather than P4, because a new run starts only as the aborting
copy rises, which drops the pop in P4 anyway.

The heads and tails of the 320 queues (64 schedules, 5 kinds) sit in flops,
so a pick reads them without a RAM cycle. The new head of a queue is known
only in P4, so a queue is not picked again until its pop has passed P3. A
pick in the cycle of that pop's P4 reads the head in the cycle after it is
written. Each queue therefore gives one descriptor every 4 cycles, and the
dispatcher as a whole one per cycle over different queues. A kind gives one
per cycle when at least four of its schedules hold credit.

Releases take four stages of their own: R1 reads the kind of the vertex
from the kind RAM, R2 registers it, R3 appends the vertex to its queue, and
R4 writes the link from the old tail. The kind RAM is kept in two copies,
because the loader writes each copy in turn and a release reads the copy
that is free. A queue is empty after a pop only if the popped head is
still its tail when the head is written in P4. An append in R3 that finds
the popped head as its tail links behind a vertex whose link the pop has
already read, so the pop takes the appended vertex as its next head. Every
stage from P1 to P4 compares its head with the tail that R3 appends behind,
which covers an append in any cycle of the pop.

Each schedule has a stack of handed-back receives, and the dispatcher
serves that stack before the schedule's RECV queue. A hand-back is pushed
in the cycle after it arrives, whatever else happens, so the dispatcher
takes one hand-back every cycle and its hand-back port needs no ready and
no buffer. The top two entries of each stack sit in flops and the rest in a
hand-back link RAM. A pop takes the top at once and reads the entry below
the new top from the RAM, which arrives in P4. A push in the meantime puts
the old top in the second place itself, and the read is then ignored. A
pick from a stack waits in the cycle after a hand-back arrives, so that the
read of the pick and the write of the hand-back never meet on the RAM's
single port. Several hand-backs of one schedule go out again in the
reverse order of their arrival.

Aborts
~~~~~~

The dispatcher registers ``abt_aborting`` once and uses that copy for
every decision. While a schedule's copy is set, its queues and stacks are
emptied in every cycle, releases and hand-backs of it are dropped, and it
is never picked. A pop that was picked before the abort is dropped in P4,
where the flag is checked again before hand-out.

Each schedule has a 4-bit run number that advances when its copy of the
flag rises. A release or hand-back is tagged with the run number of the
cycle in which it arrives on its port, and the tag travels with the entry
through the queue, the link RAM and the pop pipeline. An entry whose tag
no longer matches is stale. A stale release is dropped in R3 and never
joins a queue, because a vertex can be linked only once at a time. A stale
pop is dropped in P4 and leaves the queue alone, because the queue was
emptied by the abort and may already hold work of the next run.

``dsp_busy`` of a schedule is registered once, so it lags the dispatcher's
state by exactly one cycle. It is set from the cycle in which a release or
a hand-back of the schedule is on its port, while any of its queues or
stacks holds an entry, while a pick of it is in P1 to P4, and while a
descriptor of it waits in an output buffer. It therefore covers work from
the pick on, without a gap between the stages.

The abort unit must keep a schedule aborting until every unit's ``busy``
bit for it has been low for a settle time. For the dispatcher that time
must cover its registered copy of ``abt_aborting`` and the one-cycle lag
of ``dsp_busy``, two cycles in all, so that no descriptor of the schedule
is still on its way to an output buffer when the error completion is
posted.

Rendezvous
----------

Every posted send and receive owns a slot. Its 12-bit generation is the
INCARNATION register in the upper 4 bits and a reuse count in the lower 8.
Every message carries the slots and generations that its sender knows, and a
message whose generation does not match its slot is dropped.

The send engine keeps three indexes, all built from the shared hashed index:
unmatched sends by envelope, unmatched sends by communicator and peer (for
wildcard RCV_RDY), and matched sends by the peer that sent the request and
its receive slot (for FIN checks). Sends with the same key share one index
entry, which holds the head and tail of a doubly linked list of send slots
in a per-slot link RAM. Any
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

Send engine
-----------

The send engine (``mdo_send``) takes one operation every 4 cycles: a post,
an inbound RCV_RDY, FIN or RCV_CANCEL, or follow-up work that an earlier
operation left. A free-running phase counter splits each 4-cycle window into
fixed steps, and an operation moves through two windows, so two operations
are in flight at once.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Cycle
     - Operation
     - Other users
   * - 0
     - Issue: pick the operation from the port samples of cycle 3 and the
       follow-up queue, with its slot's descriptor read ahead, or pop a
       free slot for a post
     - Drain reads the slot word and the descriptor of the next pending slot
   * - 1
     - Each list it uses sends its key to its hashed index, as a lookup, or
       as an insert of an empty entry for a list it may append to. A post
       writes its descriptor
     - Drain writes the slot word
   * - 2
     -
     - Drain loads the control message register. First descriptor read for
       the next issue
   * - 3
     -
     - Second descriptor read for the next issue. The issue stage samples
       the descriptor and message ports. Drain picks the next pending slot
   * - 6
     - The index answers. The head found, or the named slot, is read from
       the slot RAM and from each list's link RAMs
     -
   * - 7
     - Decide, write the slot word and the links, write the index entry,
       queue pending work and follow-up work
     -

Every access to a single-port RAM therefore falls in a phase of its own, and
an operation reads the slot word and writes it in cycles 6 and 7, before the
next operation reads it. An operation that may append its slot to a list
(a post, a walk step, an answer or a take) learns only in cycle 7 whether
it does, and until then the slot can still be linked in another list of the
same kind (a take that finds its send already matched to another receive,
for example). So the links of an appended slot are written in cycle 7 with the commit, never in cycle 6. The
new tail's own next link is not written at all, and a next link read from a
list's tail is ignored. Operations on one slot in consecutive windows need
neither a stall nor forwarding. Operations on one list key do: the index
answers 5 cycles after the lookup, after the next operation has already
sent its own. Each list keeps the entry that the previous operation wrote,
and an operation whose key equals the previous one's takes that entry
instead of the index's answer. A list that becomes empty keeps its key in the
index when the next operation uses the same key, so that operation's lookup,
already on its way, stays true, and that operation removes the key if the
list is still empty. Back-to-back messages on one key are therefore handled
by forwarding, and on one slot by the fixed windows.

The descriptor RAM, the free slot stack and the pending queue follow the
array rule of the timing section. Their ports are driven from flops loaded a
cycle ahead of each access, and their read words are registered before any
logic uses them. The lists send their keys in cycle 1, so the descriptor of
an operation that names its slot is read before the operation issues. In
cycle 2 the issue stage reads the slot of the follow-up at the head of its
queue, or else of the message at the port. In cycle 3 it reads what the first
read missed, in this order: a follow-up queued since, the follow-up that
operation B always leaves (the take after a live wildcard head, the abort of
a live schedule head), a message that arrived since, or the follow-up that
operation B may leave (the take of another peer's send, a re-answer, the
first or the next seek of a restarted send, an abort of a held slot). An operation that names a slot read by neither waits for
the next window. A post writes its descriptor in cycle 1, before both reads,
so a word read ahead is always the last one written. An operation held for
replay keeps its descriptor, and a later write to its slot reaches that copy
too. The second read is chosen in cycle 2, so a message that first shows at
the port in cycle 3 or 0 waits one window more than it would if the
descriptor were read in the issue cycle.

The issue stage samples both ports in cycle 3, ahead of the issue cycle. It
keeps whether each port holds a request, whether the message's descriptor
has been read, the message's peer, whether it is a FIN or can start a chain,
the post's peer, whether the post's schedule is aborting, and the schedule
that an abort would take. The choice in cycle 0 uses only these flops and the
engine's own state, so ``snd_dsp_ready``, ``snd_msg_ready`` and the stack pop
come from flops, and no path runs from an input port to an output port. This
relies on both ports holding a request unchanged until it is taken, which the
engine's checker asserts. A request that first shows at its port in cycle 0
waits for the next window. A post whose schedule was aborting in cycle 3 is
taken and dropped. A post taken in the first cycle of an abort is therefore
still posted, and the abort removes it with the schedule's other sends. The
cycle 3 sample is the one register on ``abt_aborting`` that the abort settle
time allows.

The stack keeps its top entry in flops, where a post pops it in the issue
cycle, and refills it from the RAM in the next cycle. A freed slot goes to
the top when the top is empty and no refill is on its way, and into the RAM
otherwise, so slots are not handed out strictly in last-freed order. The
pending queue keeps its oldest entry in flops in the same way, so the drain
reads the slot word and the descriptor of a popped slot with addresses from
flops. The slot RAM, the link RAMs of the four lists and the ways of the
hashed indexes do not follow the rule yet.

The slot RAM and the link RAMs take the index answer of cycle 6 as their
address in the same cycle, and their read words reach the decision in
cycle 7 through logic. With an address flop and a read register on each, the
decision would move to cycle 9 and its writes to cycle 10, and a third
operation would be in flight. The lists would then have to forward the
entries of the two operations ahead, because the operation two behind sends
its lookup before the index is written. The drain and the commit stage would have to
forward slot words to each other, and the issue stage would have to replay
the two operations behind a chain. Two operations in flight would instead
need the index answer in cycle 4, which takes a lookup in the issue cycle
and an answer from the decide stage of the index rather than from its
response register.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``mdo_send``
     - Phase counter, slot and descriptor RAMs, the list requests
   * - ``mdo_send_issue``
     - Issue choice, descriptor reads ahead of issue, follow-up queue, held
       and replayed operations, walker
   * - ``mdo_send_list``
     - One list: its index requests, forwarding and link RAMs (four
       instances: envelope, peer, matched, schedule)
   * - ``mdo_send_commit``
     - Cycles 6 and 7: the sender rules, slot words and list commits
   * - ``mdo_send_order``
     - Posting count and order RAM, the comparisons of a seek
   * - ``mdo_send_drain``
     - Pending work queue, message choice and the control message register
   * - ``mdo_send_stack``
     - Free slot stack, its top entry in flops

A send found by a specific RCV_RDY is taken in one operation, which removes
it from its envelope and peer lists and appends it to the matched list of
the request's peer and receive slot. The slot word keeps that peer while the
send is matched, because a send found by envelope can belong to another peer
than the request when the rank map changed between loads. A FIN, a
RCV_CANCEL, a re-answer and an abort therefore find the send under the peer
that asked for it, and the drain sends the ACK to that peer. A FIN writes
its own peer into the word, so the FIN_ACK goes back to the peer that sent
the FIN. Every SND_RDY, including one that answers a wildcard request, goes
to the send's own peer from the descriptor.

A wildcard RCV_RDY with ANY_TAG needs the head of the peer list first and
the send's own envelope after it, so it takes two operations: the first
finds the head, the second reads that send's descriptor, checks that it is
still the head and takes it.

A FIN removes its send from the head of the matched list of its receive when
it is there. If other sends remain in that list, the FIN hands the list to
the walker. The walker reads one next link in each of the two phases that
the lists leave free and queues one step per visited send. A step restarts a
send matched to the receive at the FIN's generation, or unlinks a finished
send. Every step takes an issue slot of its own. The request that the FIN's
send had taken, when it differs from the FIN's receive, is answered again
once the last step and every seek it left have committed, so the answer sees
every restarted send in its place. RCV_CANCEL walks the same way without the
head removal. An abort takes a slot off its schedule's list in one operation
and frees it in a second.

Work that an operation leaves behind forms a chain. While a chain runs, a
new request from the same peer waits, and so does every request that could
start a chain of its own (FIN, RCV_CANCEL, a wildcard RCV_RDY, an abort).
Posts and requests of other peers go on between the chain's steps. The
operation issued right behind the one that opens a chain is already in
flight when the chain is known. If it belongs to the chain's peer or could
start a chain, it commits nothing and is issued again when the chain ends,
ahead of any later request. Requests of two peers touch disjoint lists only
because the rank map sends each rank of a communicator to one peer, so a
RCV_RDY always comes from the peer of the rank it names.

A rank map that changes between loads can break that, and a request can then
take a send of another peer. The commit stage counts the matched sends whose
request came from another peer than their own. While that count is not zero,
a FIN or RCV_CANCEL that walks a matched list, or a FIN whose send answers a
request of another peer again, holds the requests of every peer until its
chain ends, and the operation right behind it is replayed. A FIN or
RCV_CANCEL of one peer can then restart a send of another peer, and a
request of that send's peer that arrives after it still sees the restart.
A later operation of a chain that holds every peer can confirm for one peer
only (the wildcard answer of a re-answer or of an abort), and the hold stays
on every peer until the chain ends.
A FIN that answers its send's request again holds every peer in any case,
because a request of another peer that arrives after the FIN can name the
same envelope and must not take the send that the re-answer finds.

The drain holds back the messages of matched sends while a FIN or
RCV_CANCEL is in flight or a chain runs, and the SND_RDY of unmatched sends
while a wildcard answer is in flight, so no SND_RDY or ACK leaves that a
request accepted before it would cancel or merge. A finished send that is
still linked in a matched list is freed by the step that unlinks it, not by
the drain, so a walked list never reaches a reused slot.

A SND_RDY or ACK in the control message register is still owed, because it
can wait there for control credit for as long as the transport holds it. The
same holds apply to it, and while one is active its valid is low. A commit
that cancels the message (a FIN, a restart or an abort of its send) or
records SND_RDY again (a wildcard answer) withdraws it from the register.
FIN_ACK is never held or withdrawn.

.. list-table::
   :header-rows: 1
   :widths: 50 18 32

   * - Sustained intake (unit bench ``dv/tests/unit/send``)
     - Measured
     - Test
   * - Posts; RCV_RDY with posts; FIN with RCV_RDY, 8 peers
     - One every 4.00 cycles in each stream
     - ``sustained_rate_many_peers``
   * - The same streams on one peer and one communicator
     - One every 4.00 cycles in each stream
     - ``sustained_rate_one_peer``

Posting order
~~~~~~~~~~~~~

Each unmatched list runs in posting order, so its head is the earliest
unmatched send that the list holds. A post appends at the tail, and a send
leaves a list only by unlinking, which keeps the order. A restarted send must
go back to its own place, ahead of every send of the list that was posted
after it. It finds that place with seeks, one follow-up operation per list
entry visited, and both of its lists (envelope and peer) advance in the same
seek. The cost of a restart is paid in follow-up work, away from the intake.
Keeping matched sends linked in place would instead make every answer skip
the matched sends ahead of the earliest unmatched one, on the intake path.

Every post takes a 48-bit posting count as it commits, which ``mdo_send_order``
writes into an order RAM at the post's slot. The count does not wrap within
2^47 posts (about 12 days at one post every 4 cycles), so any two live sends
compare by the sign of their difference. The order RAM spans two macros in
depth and is read three times in a seek's first window: the restarted send's
own count, then the count at the cursor of each list. Its address, write data
and enables come from flops, its read data is registered, and the two
comparisons are registered before the commit uses them. Each access has a
phase of its own (the post's write in phase 1 of the next window), so the RAM
needs one port.

A restart step unlinks the send from its matched list and, when a list is
empty, appends it there at once. Otherwise it leaves the send out of that list
and queues a seek with the list's tail as cursor. A seek commits as the table
shows, for each list on its own.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cursor
     - Commit
   * - Any, list now empty
     - Append the send
   * - The tail seen by the step
     - If it is still the tail and was posted earlier, append the send.
       If it is the only send and was posted later, insert ahead of it.
       Otherwise seek again from the head.
   * - The head
     - If it is no longer the head, seek again from the new head. If it was
       posted later, insert ahead of it. If it is the tail, append.
       Otherwise seek again from its next send.
   * - A send past the head
     - If it was posted later, insert ahead of it. If it is the tail, append.
       Otherwise seek again from its next send.

An insert places the send between the cursor and the cursor's previous send,
which the seek read in cycle 6. The commit writes the cursor's prev link
and the next link of the send ahead of it, and the new send's own two links
are written in phase 0 of the next window, which the unmatched lists leave
free. An insert at the head writes the new head into the index entry.

A seek does not read the slot word of its cursor, and other operations
commit between two seeks of one send: the steps and seeks of other restarted
sends of the chain, answers of the chain (a request taken by envelope can
leave the middle of a peer list), posts, and with a rank map that gives one
envelope several peers, requests of another peer. A seek therefore checks its
cursor before it uses it. A head or tail cursor must still be the head or the
tail of the list. A cursor past the head must still have as its prev link the
send that the seek passed last, which it carries in its record. An unlink
clears the prev link of the leaving slot in the next phase, so a cursor that
has left the list fails the check. A failed check starts the seek again from
the head. With these checks the seeks of several restarted sends can run at
once, and the walker queues steps at its full rate. A request of another peer
can take the send from the list it has joined already, and a seek that finds
its send matched ends there.

A restarted send whose lists are empty costs one operation, the step. One
that was posted after every send still in its lists costs two (the step and
one seek), and one posted before all of them at most three. In general the seek
visits, one operation each, every send of the list that was posted before the
restarted one, plus one operation for each failed check. The visits are
bounded by the list, at most the 4,096 sends of the engine. Seeks are
follow-up work, so the post path and the requests of other peers go on
between them, and only the chain's peer waits (every peer while a send is
matched for another peer's request, as described above). A send restarted behind many
unmatched sends to its peer with other tags pays for the walk of its peer
list.

Receive engine
--------------

The receive engine (``mdo_recv``) runs every slot operation through a
six-stage slot pipeline, one operation per cycle. Stage 0 picks the
operation (a post, a matcher result, a start, a FIN_ACK, a read completion, a
write response, the end of a transfer's pieces, a head check of the owe queue
or an abort visit). Stage 1 holds the slot number in flops and asks the slot
table and the two link tables for the slot's words. The words come back in
stage 4, where ``mdo_recv_update`` applies the receiver rules, and every
result of stage 4 is registered in stage 5 before it reaches a queue, a
table or a counter.

Each of the three tables (``mdo_recv_table``) is two single-port copies with
a live-value table of 4,096 bits. The copy holding a slot's newest word is
looked up in stage 1, so the macros take their address, write data and
enables from flops, and their read data is registered before stage 4 uses
it. A read leaves the macros one cycle after it is asked for, and the word
returns three cycles after that. The three writes asked for in between are
forwarded into stage 4, so an operation always sees every earlier operation
on its slot, however close behind it follows.

The forwarding is decided a cycle early, in stage 3. The write asked for in
that cycle and the two before it are compared there with the read address.
The result is registered, along with the newer of the two older writes that
match, so stage 4 takes its word through one mux that is steered by flops.
No address compare lies between the read data and the update logic.

Stage 4 decides whether the slot is freed with one term per operation, taken
from the old slot word, the payload and the withdrawal lookup in the control
queue. The free steers the list removal and the stage 5 pushes, so it is kept
out of the full update of the word, which follows the same rules.

The withdrawal lookup is the last input of stage 4 to settle. It compares the
rank of every queued RCV_RDY with the first copy rank and the cancel start of
the receive before it picks the first match from the head, and returns those
two comparisons with the rank. The pick splits the ring at the head into two
halves and takes the lowest match of the upper half, or else of the lower
half, so it is a short priority tree.

The slot word holds the run in which the receive was taken from the
dispatcher, and so does the transfer's descriptor word (``u_xfer.u_desc``),
which the piece sequencer reads when the transfer starts. That word is
written from flops in the cycle after the post.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``mdo_recv_front``
     - Inbound SND_RDY, ACK and FIN_ACK, the started index, matcher requests
   * - ``mdo_recv_update``
     - Stage 4: slot states, pending work, the queued mark, FIN and abort
       rules, message build
   * - ``mdo_recv_table``
     - One table of the pipeline: two single-port copies, the live-value
       table and the forwarding
   * - ``mdo_recv_list``
     - Slot lists per schedule and the abort walk
   * - ``mdo_recv_out``
     - Queues of control messages, completions, index updates and unposts,
       the withdrawal of queued RCV_RDYs, and the rank map lookup of
       outgoing copies
   * - ``mdo_recv_stack``
     - Free slot stack
   * - ``mdo_recv_queue``
     - Queues of slot numbers: slots that owe a message, transfers to
       sequence
   * - ``mdo_recv_xfer``
     - Transfer words, the piece sequencer (``mdo_recv_issue``) and the
       operand prefetch (``mdo_recv_prefetch``)

Free slots are kept in a stack. Its top eight entries sit in a ring of
flops and the rest in a single-port RAM, which the ring spills to when it
holds six and refills from when it holds fewer than three. The RAM is
written with every slot number while the slot table is cleared after reset,
so the first posts take slots 0, 1, 2 and so on. A post pops the top, and a
slot is pushed back only by the stage 5 write that frees it, so no slot is
ever free twice. The slot freed last is taken first.

Slots that owe a control message wait in the owe queue, and started
transfers wait for the piece sequencer in the issue queue. Each queue is a
single-port RAM of 4,096 slot numbers behind a head queue of four entries in
flops. A write takes the port before a read, and a push goes straight to the
head queue while the RAM is empty. No cycle looks at more than eight
entries of either queue.

A slot enters the owe queue at most once. Its slot word carries a queued
mark, which stage 4 sets when an operation leaves the slot owing a message
and the mark is clear, and the slot number is pushed in stage 5. A head check
pops the slot at stage 0 and reads the slot word like any other operation.
It sends one owed message, and puts the slot back at the tail when the slot
still owes another (a further ANY_SOURCE copy or RCV_CANCEL), or clears the
mark when it owes nothing. A FIN that becomes owed while the head check of
its slot is in the pipeline is therefore seen by the head check, or it finds
the mark cleared and queues the slot again. The queued mark is kept when a
slot is freed and posted again, so an entry left in the queue serves
whoever holds the slot when it reaches the head, and a slot is never queued
twice.

An operation that may push a control message, a completion, an index update
or an unpost is granted only while that queue has room for every such
operation between stages 1 and 5. The queues hold eight entries each.

A receive with ANY_SOURCE or ANY_TAG is posted to the matcher with its flags,
like any other. An ANY_SOURCE post also reads the size and rank map base of
its communicator, on the loader's lookup port in a cycle that the loader
leaves free, and keeps them in its slot word. The slot then owes RCV_RDY
until a copy cursor has passed every rank of the communicator. Each drain of
the slot sends one copy, to the rank under the cursor, in ascending order
with the local rank skipped, so the copies share control credit with all
other pending work and inbound handling never waits for them. The peer of a
copy is read from the rank map as the message leaves the output queue, on
the loader's port when the loader leaves it free, one cycle before the
message is offered to the transport interface.

When an ANY_SOURCE receive starts, the copies that have not left stop. A copy
that is already in the control queue, waiting for control credit, is
withdrawn there and never offered to the transport interface, and the copy
cursor is set back to the rank of the first withdrawn copy. A cancel walk
then begins over the ranks below the copy cursor, less the local rank and
the rank whose announcement started it. Each drain sends one RCV_CANCEL
with its peer looked up as for a copy. FIN and the walk drain in any order.
A receive whose FIN_ACK arrives before the walk ends completes and is held
in a closing state until the walk ends, and only then is the slot freed.
An aborted ANY_SOURCE receive withdraws its queued copies in the same way
and walks over every copy that left. A receive of a specific source whose
RCV_RDY is still queued at its start or its unpost withdraws it too, so an
aborted receive whose RCV_RDY never left is freed at once. A withdrawn
message leaves its schedule's holdings when it is withdrawn, not when the
queue reaches it, so an abort does not wait for control credit that another
schedule holds. During the withdrawal the RCV_RDY in the queue's output
register is not offered.

Each schedule's slots form a doubly linked list, with the head and tail in
flops and the previous and next links in two tables of 4,096 entries. A post
appends its slot, and a free unlinks it, in stage 4 of the operation
concerned. The next link of a tail is never read, so each operation writes
each table at most once. Stage 4 works out the link writes and registers
them, and the tables take them from those flops in stage 5, so no table
address depends on read data of the same cycle. The read of the operation
right behind misses that one write, and stage 4 takes it from the flops
instead.

A slot is in at most one list. Stage 4 therefore finds whether its slot is a
head or a tail by comparing the slot number with the head and tail of every
live list, and a removal updates the list whose head or tail matched. The
lists never use the schedule field of the slot word, which arrives late from
the slot table. An append updates the head and tail flops at the end of
stage 4. A removal is registered and reaches them at the end of stage 5,
like the link writes, because the free decision is made late in stage 4 and
would otherwise drive every head and tail flop. Stage 4 and the abort walk
see the heads and tails with the registered removal applied. The lists
register the stage 4 operation and slot number themselves, from stage 3, so
that no path runs from an input of the lists to the walk offer.

An abort walks its schedule's list. A visit is granted only with room in the
unpost and index queues, and the next visit waits until the last one reaches
stage 4 and finds its successor, which gives one visit every 4 cycles, the
matcher's unpost rate. The successor is offered in the cycle in which the
visit is in stage 4. Only a visit applies an abort to a posted receive or to
one waiting for FIN_ACK, and the pass repeats while the schedule is still
aborting and has slots. A free of the slot that the walk points at moves the
walk on to that slot's successor, which the walk takes from the registered
removal in the next cycle. Aborting schedules are walked in turn.

The walk offer depends only on flops and on a visit in stage 4, and the
pick of the next pass is made a cycle ahead:

* The walk registers its own copy of ``abt_aborting``.
* A rotating search over the schedules that are aborting and have a live
  list picks the schedule after the one being walked, and the pick is
  registered. A new pass starts from that pick at the head as stage 4 leaves
  it, so a pick made stale by a list that has just emptied starts a pass
  that ends in the next cycle.
* A free in stage 4 does not reach the offer. When the freed slot is the one
  that the walk offers in that cycle, its visit finds a free slot and does
  nothing, which costs the walk 4 cycles.

The first visit of an abort is offered 3 cycles after ``abt_aborting``
rises. The walk only takes work away, so these registers can delay the end of
an abort but do not affect the abort settle time (see Abort settle time).

.. list-table::
   :header-rows: 1
   :widths: 55 20 25

   * - Abort case (unit bench, ``test_abort_walks_own_slots``)
     - Cycles
     - Bound
   * - 4,096 posted receives of one schedule
     - 16,405
     - One matcher unpost every 4 cycles
   * - 8 posted receives beside 4,088 of another schedule
     - 53
     - Own slots only

The intake is measured in the unit bench with a matcher model that takes a
request every 2 cycles, so that the matcher does not set the rate.

.. list-table::
   :header-rows: 1
   :widths: 50 18 32

   * - Sustained intake (unit bench ``dv/tests/unit/recv``)
     - Measured
     - Test
   * - Posts; SND_RDY with posts; FIN_ACK with SND_RDY, 192 receives each
     - 0.500, 0.394 and 0.346 per cycle
     - ``test_sustained_intake``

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
turn, and each takes effect in the order it was accepted. Its result comes 8
cycles after acceptance. Every table of the matcher (the bin ways, the slot
records, the next and previous links and the communicator words) takes its
address, write data and enables from flops and registers its read data
before any logic uses it. A read asked for in one stage therefore returns
three stages later, and a lookup that addresses one table from another's
data spends those stages between the two.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Stage
     - Post
     - Match
     - Unpost
   * - 0
     - Accepted
     - Accepted
     - Accepted
   * - 1
     - Hash the envelope, ask for its two sets
     - Hash the envelope, ask for its two sets
     - Ask for the slot record and links
   * - 2
     - Bins read
     - Bins read
     - Slot tables read
   * - 3
     - Read data registered
     - Read data registered
     - Read data registered
   * - 4
     - Compare the eight ways, pick a free way
     - Compare the eight ways, ask for the head's record and next link, look
       the envelope up in the store
     - Ask for the record's set of the bins, look the slot up in the store
   * - 5
     - Communicator word read
     - Slot tables and communicator word read
     - Bins and communicator word read
   * - 6
     - Read data registered
     - Read data registered
     - Read data registered
   * - 7
     - Check the quarter, choose bins or store, ask for the writes
     - Choose the older of the head and the store hit, ask for the writes
     - Unlink the receive, ask for the writes
   * - 8
     - Tables written, ``mat_post_done`` valid
     - Tables written, ``mat_decision`` valid
     - Tables written

Each table is read in stage 2 or stage 5 and written in stage 8. An
operation issued 6 cycles after another would read a table in the cycle of
the other's write, so the matcher skips that issue cycle. Issues 4, 5, 7 or
more cycles apart go ahead. Between its stage 2 read and stage 4, an
operation issued 4 or 5 cycles after another sees that operation's writes
land. The bin table and the slot tables, which are read in stage 2, keep
their last write in flops and return it in place of the read word when the
address is the same, so every operation sees the effect of every operation
accepted before it. The reads of stage 5 come after the writes of the
previous operation and need no forwarding. Receives are doubly linked, so a
removal from the head, middle or tail of a FIFO takes one issue slot. A
removal of a slot that is not posted is ignored.

A match request waits at most 11 cycles for its issue slot, behind one post
and one unpost, so the longest time from header to decision is 19 cycles.

Ordered store
~~~~~~~~~~~~~

The store (``mdo_matcher_store``) holds up to 512 receives in flops, each
with its slot, communicator, rank, tag, wildcard flags and sequence number.
The live entries always sit at positions 0 to n-1 in posting order. A post
writes position n, and a removal moves every entry above the removed one
down by one position, so the store never needs sorting and the oldest hit is
the lowest position.

A match or an unpost looks the store up in the same pipeline as the bins.
Stage 4 compares the envelope, or the slot of an unpost, with all 512
entries. An entry matches an envelope when its communicator is equal, its
rank is equal or it has ANY_SOURCE, and its tag is equal or it has ANY_TAG.
Stage 5 forms the prefix OR of the 512 hit bits, which marks the first hit
and every position above it. Stage 6 selects the slot and sequence number of
the first hit, and stage 7 compares that number with the FIFO head's,
relative to the communicator's next number. A post appends at the end of
stage 7. A removal is applied one cycle later, in stage 8, with the prefix
mask as the shift mask. The next operation compares in that same cycle, so
its hit bits are shifted down by the same mask to index the store as it will
be. The stage 7 comparison therefore drives one flop, not the 47,000 flops
of the store.

The slot record of a stored receive carries a store flag. An unpost reads
the record as for a binned receive, leaves the bins alone when the flag is
set, and still lowers the quarter count of the receive.

Matcher requests
~~~~~~~~~~~~~~~~

The receive engine drives three request ports (``rcv_post``, ``rcv_match``
and ``rcv_unpost``). Each request holds its valid and fields until it is
accepted. The matcher accepts at most one request every 4 cycles, and none
before ``mat_init_done`` rises. Every accepted post gets exactly one
``mat_post_done`` and every accepted match exactly one ``mat_decision``, 8
cycles after acceptance, in acceptance order. An unpost has no result.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request
     - Outcome
   * - Post, exact, its envelope holds a way
     - Appended to the envelope's FIFO. ``mat_post_done_ok`` is 1.
   * - Post, exact, new envelope
     - Takes a free way of the emptier of its two sets, bank 0 on a tie. If
       both sets are full it goes to the store. ``mat_post_done_ok`` is 1.
   * - Post with ``rcv_post_any_source`` or ``rcv_post_any_tag``
     - Goes to the store. The rank is ignored with ANY_SOURCE and the tag
       with ANY_TAG. ``mat_post_done_ok`` is 1.
   * - Post that needs the store while it holds 512 receives
     - Handed back, ``mat_post_done_ok`` is 0.
   * - Post whose sequence number would open a quarter of its communicator
       that still holds live receives
     - Handed back, ``mat_post_done_ok`` is 0, whatever the kind of receive.
   * - Match
     - ``mat_decision_found`` is 1 with the slot of the earliest-posted live
       receive of the communicator that the envelope matches, whether it
       sits in the bins or in the store, and that receive is removed.
       Otherwise ``mat_decision_found`` is 0. ``mat_decision_id`` returns
       ``rcv_match_id``.
   * - Unpost
     - Removes the receive of the slot from its FIFO or from the store. A
       slot that is not posted is ignored.

A hand-back changes nothing in the matcher. It takes no sequence number and
no quarter count, so the receive engine can offer the same receive again
later, and in the meantime it returns the descriptor to the dispatcher on
``rcv_back``. The matcher never waits for store space, so a full store holds
up no other post. The matcher keeps no schedule number (``rcv_post_sched``
is unused). An abort removes a schedule's receives from the bins and the
store alike with one unpost per posted receive.

Transport interface
-------------------

The transport interface builds SEND_INLINE, RDMA_READ and RDMA_WRITE work
requests. Its 256-entry work request table records the owner, schedule and
context of each request, and the entry number is the tag. The table is split
into a control pool of 64 tags and a bulk pool of 192, and the credit count of
each class is capped at its pool size, so bulk reads can never starve control
messages. Control requests go ahead of bulk ones.

The issue stage raises the ready of the request that it picks and pushes the
work request in the same cycle. The readies depend on the valids of the four
requesters and on registered state only. ``csr_credit_load`` is registered
first, so the credits are loaded one cycle after it, if none is in use then,
and nothing is issued in that cycle. The table entry of the new tag, its
schedule count, its receive context and its gate flags are written one
cycle after the pick, from registers that hold the allocation and count
toward ``xp_busy`` meanwhile. In that cycle the gate takes the new flags
from the register (see Receive data gate), and nothing else reads the
entries, because a completion or a response beat follows the acceptance of
the work request, which is one cycle after the pick at the earliest. The
table compares ages with a registered copy of ``csr_wr_timeout``.

The one-sided path counts a taken piece and a forwarded response against
their context a cycle later, and it does not report the context finished
before then. It judges a finished GET or PUT silent from a registered copy
of ``abt_aborting``, so one that finishes in the first cycle of an abort can
still report its vertex, and the resolver drops that completion as it drops
any other of an aborting schedule.

Completions are accepted every cycle and routed to the receive engine, the
one-sided path or the credit pool. A background sweep ages every entry. An
entry older than the timeout reports a timeout to its owner and becomes an
orphan. Its data beats and completion are discarded when they arrive, and only
that completion frees the tag and returns the credit.

The sweep reads one entry per cycle and never stops, so it passes every entry
once in 256 cycles, and an entry found past WR_TIMEOUT reports four cycles
after it was read. A timeout is therefore reported between WR_TIMEOUT + 3 and
WR_TIMEOUT + 259 cycles after its work request was accepted, however many
completions arrive meanwhile. The specification allows WR_TIMEOUT + 512.

The abort unit, the receive engine and the one-sided path each take one
report per cycle, and the completion port is never held, so a timeout and a
completion can meet on a report port. The timeout goes first. A completion
that needs a port taken by the timeout is deferred. Its credit returns at
once, but its tag stays allocated and its schedule stays busy until the sweep
next reaches the tag and reports the completion. A deferred report also needs
the port that frees tags, so every completion beside it is deferred as well.
A deferred completion is reported at most 259 cycles later than it would have
been. While a completion arrives in every cycle, each deferred report defers
the completion beside it, so a deferral is handed on from pass to pass and
keeps one tag out of its pool until the completions leave a gap. STATUS.XPORT_IDLE and CREDIT_LOAD follow the credits, so they never wait
for a deferred report. The unit checker asserts both bounds in every cycle
(``a_timeout_bound``, ``a_deferred_bound``).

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

The buffer is banked by beat. Bank b holds beat b of every chunk, so a read
beat and an operand beat meet on one bank only when their beat numbers match.
An R beat is registered, its bank is looked up from the chunk's beat count in
the next cycle, and it writes its bank in the cycle after that. The write
always wins its bank, so R is never held back, and a client that asks for
the same bank in that cycle waits one cycle. Every bank takes its address,
enable and write data from registers of its own, and its read data goes into
a register before the 16-to-1 bank multiplexer, whose output is registered
once more. A client therefore receives its beat four cycles after the grant
(``MDO_ROB_READ_LATENCY``). The ring fetch and loader streams and the copy
engine count their reads in flight against an 8-beat FIFO each, which sits in
``mdo_ram_1r1w`` behind a register slice, so a client that takes one beat per
cycle is never held back by the latency. The reduce path carries the
received beat beside its operand read for the same four cycles.

The next free chunk is picked one cycle ahead from the chunks that are
neither busy nor on offer, so a read takes a registered chunk number. The
write engine keeps two such offers of free write tags, the lowest for reduce
results and the highest for other bursts. The last free tag is left to a
reduce result that is waiting for one, so the two offers are never taken as
one tag. A tag freed by B is offered again two cycles later.

A receive moves its data in pieces that never cross a 2 KB boundary of the
local buffer, one RDMA read each. A plain receive writes each response as one
write burst, which works because a response arrives contiguously. A reduce
receive reserves a chunk and issues the operand read of each piece before the
piece's RDMA read. It may prefetch the operands of its first 8 pieces when it
is posted, and prefetching receives together hold at most 32 chunks, half of
the buffer. Receive data has priority on the write channel, and the channel
switches between clients only at burst boundaries.

The transport interface takes the first beat of a reduce response only once
the mover marks the piece's chunk open, so a response never stops midway for
its operand. The mover opens a chunk when its operand read is complete, when
that read failed or when the chunk's schedule is aborting. The port decides
on ``s_axis_rxd_tuser`` in the cycle that the beat is offered, from one open
bit per tag kept in flops (see Timing). A wait at the port is bounded by the
memory latency, because the operand read of a piece is issued before its
RDMA read.

Prefetch lets the first 8 pieces of a receive start at once, while the
operand read of the ninth starts only at the match. A stream that started on
the prefetched pieces would run dry after 128 beats and wait most of a memory
latency for the ninth. The receive engine therefore holds the chunks of the
prefetched pieces closed until the operand of the first piece after them (the
anchor) is in. The hold is dropped when the receive has no such piece, and
when its sequencer makes no progress for 32 cycles, so a hold can never wait
on a chunk or a credit that only the held responses would return.

With 640 cycles of memory latency, 64 reads of 1 KB would supply at most 512
beats every 648 cycles, about 0.79 beats per cycle. Chunks of 2 KB double the
window to 1,024 beats, which leaves margin for the transport's own latency and
for the time data spends in the buffer.

The reduce rate is a sustained rate. It is measured on ``s_axis_rxd`` from
the first beat that the engine accepts to the last beat of the 256 KiB
segment, and the write channel is measured the same way. The wait from the
first beat offered to the first beat accepted is reported beside it as a
latency. A receive cannot read its operand before it is posted, and that read
takes the full memory latency of 640 cycles. When the transport answers an
RDMA read within 16 to 32 cycles, the first beat therefore waits about 600
cycles for its operand, and no design can accept it sooner.

Reduce datapath
---------------

The datapath takes one beat per cycle in every format and operator and never
stalls. Every result leaves exactly 8 cycles after its operands
(``MDO_RED_LATENCY``) in both variants, so results keep their order across
formats and operators. A ``user`` field travels beside the data so the mover
can match each result to its piece. The mover admits a beat only while its
32-entry result buffer has room for every beat in flight, which the 8-cycle
latency and the buffer's read leave room for at full rate.

The beat is split into lanes of 32 bits (COE-A, ``mdo_reduce_lane_a``) or 64
bits (COE-H, ``mdo_reduce_lane_h``). Both variants are built from the same
source, and the ``VARIANT`` parameter picks the lane type.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Lane
     - Unit
     - Elements and operators
   * - COE-A
     - FP32 adder (``mdo_fp_add``)
     - FP32 SUM. INT32 SUM, and MIN and MAX of FP32 and INT32, pass
       through its bypass.
   * - COE-A
     - Two 16-bit units (``mdo_reduce_half``)
     - BF16 and FP16, one element each
   * - COE-A
     - Four 8-bit units (``mdo_reduce_quarter``)
     - E4M3 and E5M2, one element each
   * - COE-H
     - FP64 adder
     - FP64 SUM. INT64 SUM, MIN and MAX of every format, and the bitwise
       operators pass through its bypass.
   * - COE-H
     - Two FP32 adders
     - FP32 and INT32 SUM
   * - COE-H
     - Multiplier (``mdo_fp_mul``)
     - PROD of one FP64 or INT64 element, or of two FP32 or INT32 elements

The 16-bit and 8-bit units are narrower than FP32 but give the same bits as
the FP32 computation. A 16-bit unit adds in a format with 8 exponent and 10
fraction bits, and an 8-bit unit in one with 5 exponent and 3 fraction bits.
Both formats hold every input exactly, and the sum is rounded once, at the
precision of the element format. Rounding first to FP32 and then to a format
of p significand bits gives the same result for a sum whenever FP32 has at
least 2p + 1 bits, which holds for FP16 (p = 11) and every narrower format. A
sum that falls below the normal range of its format is exact, so the
conversion back to FP16 or E4M3 shifts out only zeros. MIN and MAX compare
the raw bits in sign and magnitude order and need no conversion.

The multiplier forms 16 partial products of 16 x 16 bits in one stage,
compresses them to two rows with six levels of carry-save adders in the next,
and adds the two rows in the stage after. The 53 x 53-bit FP64 product and the two 24 x 24-bit FP32
products come from the same array. For two 32-bit elements the partial
products that cross the halves are left out. A product is then normalized in
one shift, to the left up to its leading one or to the right for a
subnormal result, and rounded to nearest even.

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Stage
     - Adders and compare
     - Multiplier
   * - 0
     - Operand registers
     - Operand registers
   * - 1
     - Order by magnitude, exponent difference, MIN, MAX and bypass word
     - Significands, special values, exponent sum
   * - 2
     - Align the smaller significand
     - 16 x 16 partial products
   * - 3
     - Add or subtract
     - Carry-save compression
   * - 4
     - Normalize
     - Carry-propagate add
   * - 5
     - Round
     - Leading zeros and shift amount
   * - 6
     - Convert back to the element format (COE-A), wait (COE-H)
     - Shift, guard and sticky bits
   * - 7
     - Result register
     - Round and result register

A 32-bit add takes about 1.1 ns at the slow corner and a 16 x 16 multiply
about 1.5 ns, against a cycle of 1.876 ns, so no stage holds more than one
of either. A format and operator pair that the loader refuses gives an
all-zero beat.

RAMs
====

Every RAM sits behind ``mdo_ram_sp``, which has one port, a registered read of
one cycle and whole-word writes, because the ASAP7 macros are single-port
without a write mask. The dispatcher's ready link table and
the mover's result and client FIFOs sit behind ``mdo_ram_1r1w``, which has one read and
one write port and maps to the platform's register files. A read of the word written in the same cycle
returns an undefined value, and the simulation model returns X for it. A table that needs a read and a write in one cycle is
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
   * - Completion queue
     - Resolver
     - One span slot per physical vertex in two banks, one write and one
       read per cycle
   * - Ready link RAM
     - Dispatcher
     - One per physical vertex in 17 groups of 1,024, one enqueue and one
       dequeue per cycle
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
   * - Send link RAMs
     - Send engine
     - Previous and next links of each of its four lists, one entry per
       send slot
   * - Work request table
     - Transport interface
     - 256 entries
   * - Reorder buffer
     - Operand mover
     - 64 chunks of 16 beats
   * - Rank map
     - Registers
     - 16,384 peer numbers

For synthesis, ``syn/mdo_ram_sp.v`` and ``syn/mdo_ram_1r1w.v`` replace the
behavioural wrappers and tile each RAM with ASAP7 macros: ``fakeram7`` macros
for one port and ``fakeregfile`` macros for one read and one write port. A view
picks the macro shape that gives the lowest total area for the RAM's depth and
width, where every macro is charged 1,000 um2 on top of its own area for its
halo and pin access. Deep RAMs are split by the upper address bits, and the
row of the last read selects the read data, so the views rely on a macro
holding its read data until its next read. The table lists every RAM
instance of the engine, 183 in all, which map to 735 macros.

.. list-table::
   :header-rows: 1
   :widths: 44 8 16 8 24

   * - Instance
     - Count
     - Words x bits
     - Ports
     - Macros each
   * - ``u_csr.u_rankmap_ram``
     - 1
     - 16,384 x 16
     - 1RW
     - 8 ``fakeram7_2048x39``
   * - ``u_loader.u_edge.u_span``
     - 1
     - 16,384 x 31
     - 1RW
     - 8 ``fakeram7_2048x39``
   * - ``u_loader.u_edge_blocks.u_next``
     - 1
     - 1,088 x 11
     - 1RW
     - 1 ``fakeram7_2048x39``
   * - ``u_loader.u_emap``
     - 1
     - 1,024 x 11
     - 1RW
     - 1 ``fakeram7_2048x39``
   * - ``u_loader.u_sched.u_sched``
     - 1
     - 64 x 81
     - 1RW
     - 1 ``fakeram7_64x256``
   * - ``u_loader.u_vertex_blocks.u_next``
     - 1
     - 1,088 x 11
     - 1RW
     - 1 ``fakeram7_2048x39``
   * - ``u_loader.u_vmap``
     - 1
     - 1,024 x 11
     - 1RW
     - 1 ``fakeram7_2048x39``
   * - ``u_resolver.u_count.g_bank[*].u_bank.u_copy*``
     - 16
     - 2,176 x 42
     - 1RW
     - 4 ``fakeram7_2048x39``
   * - ``u_resolver.u_walk.u_cplq.g_bank[*].u_slot_ram``
     - 2
     - 8,704 x 48
     - 1RW
     - 10 ``fakeram7_2048x39``
   * - ``u_resolver.u_vtx_ram``
     - 1
     - 17,408 x 40
     - 1RW
     - 18 ``fakeram7_2048x39``
   * - ``u_resolver.u_walk.u_edge_ram``
     - 1
     - 69,632 x 15
     - 1RW
     - 34 ``fakeram7_2048x39``
   * - ``u_resolver.u_walk.u_link_ram``
     - 1
     - 1,088 x 11
     - 1RW
     - 1 ``fakeram7_2048x39``
   * - ``u_dispatch.u_back.u_link.g_group[*].u_ram``
     - 9
     - 2,048 x 20 (1,024 x 20 for the last)
     - 1RW
     - 1 ``fakeram7_2048x39``
   * - ``u_dispatch.u_kind_a.g_group[*].u_ram``
     - 9
     - 2,048 x 3 (1,024 x 3 for the last)
     - 1RW
     - 1 ``fakeram7_2048x39``
   * - ``u_dispatch.u_kind_b.g_group[*].u_ram``
     - 9
     - 2,048 x 3 (1,024 x 3 for the last)
     - 1RW
     - 1 ``fakeram7_2048x39``
   * - ``u_dispatch.g_link_group[*].u_link``
     - 17
     - 1,024 x 19
     - 1R1W
     - 8 ``fakeregfile_128x64``
   * - ``u_dispatch.u_op_ram.g_group[*].u_ram``
     - 17
     - 1,024 x 245
     - 1RW
     - 4 ``fakeram7_256x256``
   * - ``u_matcher.u_bins.g_cell[*].u_way``
     - 8
     - 1,024 x 79
     - 1RW
     - 3 ``fakeram7_2048x39``
   * - ``u_matcher.u_comm``
     - 1
     - 64 x 76
     - 1RW
     - 1 ``fakeram7_64x256``
   * - ``u_matcher.u_slots.g_bank[*].u_record``
     - 4
     - 1,024 x 45
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_matcher.u_slots.u_next``
     - 1
     - 4,096 x 12
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_matcher.u_slots.u_prev``
     - 1
     - 4,096 x 12
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_descriptor``
     - 1
     - 4,096 x 211
     - 1RW
     - 12 ``fakeram7_2048x39``
   * - ``u_send.u_drain.u_queue``
     - 1
     - 4,096 x 12
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_env_list.g_hashed.u_index.g_slot[*].u_way``
     - 8
     - 1,024 x 80
     - 1RW
     - 3 ``fakeram7_2048x39``
   * - ``u_send.u_env_list.u_next``
     - 1
     - 4,096 x 13
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_env_list.u_prev``
     - 1
     - 4,096 x 13
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_free_stack.u_ram``
     - 1
     - 4,096 x 12
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_match_list.g_hashed.u_index.g_slot[*].u_way``
     - 8
     - 1,024 x 54
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_match_list.u_next``
     - 1
     - 4,096 x 13
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_match_list.u_prev``
     - 1
     - 4,096 x 13
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_peer_list.g_hashed.u_index.g_slot[*].u_way``
     - 8
     - 1,024 x 48
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_peer_list.u_next``
     - 1
     - 4,096 x 13
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_peer_list.u_prev``
     - 1
     - 4,096 x 13
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_sched_list.u_next``
     - 1
     - 4,096 x 13
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_sched_list.u_prev``
     - 1
     - 4,096 x 13
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_send.u_state``
     - 1
     - 4,096 x 69
     - 1RW
     - 4 ``fakeram7_2048x39``
   * - ``u_recv.u_front.u_started.g_slot[*].u_way``
     - 8
     - 1,024 x 53
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_recv.u_list.u_next.u_copy*``
     - 2
     - 4,096 x 13
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_recv.u_list.u_prev.u_copy*``
     - 2
     - 4,096 x 13
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_recv.u_slots.u_copy*``
     - 2
     - 4,096 x 339
     - 1RW
     - 18 ``fakeram7_2048x39``
   * - ``u_recv.u_free.u_ram``
     - 1
     - 4,096 x 12
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_recv.u_owe.u_ram``
     - 1
     - 4,096 x 12
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_recv.u_issue.u_ram``
     - 1
     - 4,096 x 12
     - 1RW
     - 2 ``fakeram7_2048x39``
   * - ``u_recv.u_xfer.u_desc``
     - 1
     - 4,096 x 150
     - 1RW
     - 8 ``fakeram7_2048x39``
   * - ``u_recv.u_xfer.u_xfer``
     - 1
     - 4,096 x 112
     - 1RW
     - 6 ``fakeram7_2048x39``
   * - ``u_xport.u_rxd.u_context.u_copy*``
     - 2
     - 256 x 111
     - 1RW
     - 1 ``fakeram7_256x256``
   * - ``u_xport.u_table.u_stamp.u_copy*``
     - 2
     - 256 x 52
     - 1RW
     - 2 ``fakeram7_128x64``
   * - ``u_mover.u_rob.g_bank[*].u_bank``
     - 16
     - 64 x 1,024
     - 1RW
     - 4 ``fakeram7_64x256``
   * - ``u_mover.u_rxd.u_result.u_ram``
     - 1
     - 32 x 1,026
     - 1R1W
     - 17 ``fakeregfile_64x64``
   * - ``u_mover.u_hq_stream.u_out.u_ram``, ``u_mover.u_ldr_stream.u_out.u_ram``
     - 2
     - 8 x 1,026
     - 1R1W
     - 17 ``fakeregfile_64x64``
   * - ``u_mover.u_copy.u_out.u_ram``
     - 1
     - 8 x 1,024
     - 1R1W
     - 16 ``fakeregfile_64x64``

Flow control
============

Every internal valid and ready pair follows the AXI stream rules. A port
marked valid-only in the next section has no ready, and its receiver must take
a transfer in every cycle. Valid-only ports are used where the receiver can
always absorb the event, for example releases into the ready queues.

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
  entries stay as orphans until their completions arrive. It stops cutting
  the schedule's PUT or GET into pieces, so only a piece already cut can
  still be issued.
* The mover frees chunks reserved for pieces whose RDMA read was never issued
  at once, and the others when their read completes.

Each unit drives a ``busy`` bit per schedule while it holds anything of that
schedule, including queued completions and handed-out descriptors. The abort
completes once all ``busy`` bits of the schedule have been low for the settle
time given in the timing section. The abort unit then reports the error, and
the schedule's outstanding-transfer count is cleared. The handle stays loaded
and can be rerun.

The host queue interface numbers the runs of each handle modulo 256 and drives
the numbers on ``hq_run_number``. A unit takes the number of an operation's
schedule when it takes the operation from the dispatcher. The send engine
keeps it in the slot's descriptor word, the receive engine in the slot word
and in the transfer's descriptor word, and the one-sided path of the transport
interface with the PUT or GET. Every control message and RDMA read carries it
to the transport interface (``snd_ctl_run``, ``rcv_ctl_run``, ``rcv_rd_run``),
which stores it next to the work request tag when it allocates the tag and
reports it with every TRANSPORT and WR_TIMEOUT error (``xp_abort_run``). A
FIN_ACK, or a RCV_CANCEL of a completed ANY_SOURCE receive, that waits for
control credit until the next run has started therefore keeps the run of its
operation. The abort unit drops a transport error whose number is not the
current one of its schedule, so a late completion of run k, for example of a
FIN_ACK, cannot abort run k + 1. The other error sources need no number. A
protocol slot raises INDEX_FULL or TRUNCATED only while its operation is
unfinished, and an AXI transaction of the mover always belongs to an
unfinished operation or to an abort, which drains it before the next run can
start.

Ring traffic belongs to no schedule. An error on it stops the ring fetch and
the completion writes and raises the fatal status. CQ_TAIL and the completion
counter stop with it, and write responses taken later are ignored.
Completion entries produced after it are dropped, so a run that ends still
returns its handle to LOADED and is counted.

Deadlock freedom
================

The design avoids deadlock by construction.

* Control messages have their own streams, their own credits and their own
  tag pool, and control work requests go ahead of bulk ones. Control traffic
  never waits behind bulk traffic.
* Inbound control processing only updates slot state and records pending
  work. It never waits on a resource that the transmit path holds.
* Hashed inserts never wait. A full index aborts the owning schedule.
* The ready queues are linked through per-vertex storage, and the completion
  queue has a slot for every vertex, so none of them can fill.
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
``*_busy[s]`` is high while a unit holds anything of schedule s, at most one
register after the work. ``abt_aborting[s]`` is high from the first error of
schedule s until its abort completes, and falls in the cycle of
``abt_done_valid`` for s.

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
       A done can follow the first cycle of an abort, and the host queue
       then ignores it.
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
     - valid, ready. ``snd_ctl_valid`` of a SND_RDY or ACK, and
       ``rcv_ctl_valid`` of a RCV_RDY with a specific source, may fall
       without a transfer. The receive engine withdraws a queued RCV_RDY
       when its receive starts. An ANY_SOURCE copy counts as sent once it
       is queued, so its rank gets a RCV_CANCEL instead.
     - Outgoing control messages with peer, schedule and the run of their
       operation. The transport
       interface takes one only with control credit and keeps no state
       from an offer that it did not take.
   * - ``rcv_rd``, ``xp_rcv_rd_done``
     - receive engine, transport interface
     - valid, ready. Done is valid-only.
     - One RDMA read piece with its reduce context and run, and its
       completion.
       The completion carries a forwarded flag, which is 1 when the
       response's beats went to the mover and 0 when they were dropped or
       never came. It also names the chunk of a reduce piece, which the
       receive engine releases when the flag is 0.
   * - ``rcv_chunk``, ``rcv_chunk_free``
     - receive engine, mover
     - valid, ready. Free is valid-only.
     - Reserve a chunk and read an operand into it, release a chunk
   * - ``mov_chunk_open``, ``mov_chunk_open_next``
     - mover to receive engine, transport interface
     - level, one bit per chunk
     - Chunk open to the port. ``mov_chunk_open_next`` is the value that
       ``mov_chunk_open`` takes at the next edge, for the transport
       interface's per-tag gate bits.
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

Timing
======

Every unit must meet 1.876 ns at the ASAP7 slow corner after placement. The
block constraints (``syn/constraints.sdc``) leave a third of the cycle
(625 ps) outside the unit at each port, for the driving flop, its output
logic and the wire ahead of an input, and for the receiving logic and setup
after an output. Most long paths come from large arrays and from signals
with a very wide fan-out, so every unit follows these rules.

* An array that spans more than one macro takes its address, write data and
  enables from flops, and its read data is registered before any logic uses
  it. A pipeline that reads one array to address another therefore spends a
  cycle between the two, and keeps its rate by forwarding.
* No cycle scans a set wider than 512 entries. Free slots come from free
  lists kept in RAM, and pending work waits in FIFOs of slot numbers rather
  than in bitmaps with a first-set pick.
* Signals that fan out to every schedule, lane or macro, such as the aborting
  flags and the reduce format, are registered near their loads, in copies
  where needed.
* An abort completes only after every unit has seen its flag, as set out
  below.
* No path runs through logic from an input port of the engine to an output
  port, except the operand gate of ``s_axis_rxd`` described below.
  ``make synth`` lists every such path of the whole engine by its ports and
  fails on any other.

Receive data gate
-----------------

``s_axis_rxd_tready`` is ``ready_q & (middle_q | gate_open_q[tuser])``, a
256-to-1 lookup of one flop and one gate into the registered ready. It is
the engine's only input-to-output path, and it has the 626 ps that the
block constraints leave between an input and an output. The context table
is read in every cycle in which a first beat is offered, held or not, so its
enables and address do not wait for the lookup. Only the word read in the
cycle of the handshake is used.

Each tag keeps its reduce flag and chunk number in flops beside the context
table, and an open bit ``gate_open_q``. In every cycle the bit of tag t
takes the value

``!reduce[t] | !sent_next[t] | orphan_next[t] | mov_chunk_open_next[chunk[t]]``

where ``sent_next`` and ``orphan_next`` are the next state of the work
request table's outstanding and timed-out marks, and
``mov_chunk_open_next`` carries the chunk openings, read failures and
aborting flags one cycle ahead of the mover's registered flags. A bit
therefore reads in every cycle exactly what a lookup of the tag's chunk in
``mov_chunk_open`` would give. It is closed from the first cycle in which
the lookup is closed (a chunk that closes, a reduce read accepted on a tag
whose last read left the bit open) and open from the first cycle in which
the lookup is open (the chunk opens, its read fails, the schedule aborts,
the read times out or completes). A tag is allocated only while it is not
outstanding and is accepted a cycle later at the earliest, so the bit
computed in the cycle of an allocation may still use the last read's flags.
In the next cycle the tag's flag and chunk come from the allocation
register, because the per-tag flops take them only at the end of that
cycle.
The checker of the transport interface compares every bit with the chunk
lookup in every cycle.

The gate is kept at the port. A register slice ahead of it would take a beat
before it is judged, and a one-beat response held there can see its read
completed and its tag reissued to another read before it is judged. A slice
would also take beats ahead of a closed gate, which starts the measured rate
window before the operand has arrived.

Abort settle time
-----------------

Registered copies of ``abt_aborting`` let a unit pick or release work for a
schedule in the cycle after the abort unit has raised the flag. The abort
unit must not report the schedule idle before that work shows in a
``busy`` bit. Every unit keeps this contract:

* A unit registers ``abt_aborting`` at most once before its loads.
* A unit counts work from the stage that picks or releases it, and its
  ``busy`` output lags that work by at most one register.

``mdo_abort`` registers the ``busy`` vectors once more and completes an abort
only after three consecutive idle samples taken while the schedule is
aborting (``SETTLE_CYCLES``). The table counts cycles from the first cycle in
which ``abt_aborting[s]`` is high.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Event
     - Cycle
   * - Last cycle in which a unit can pick work of s
     - 0
   * - The unit's copy of the flag is set
     - 1
   * - That work shows in the unit's ``busy`` output
     - 1
   * - That work shows in the abort unit's registered ``busy``
     - 2
   * - Idle samples that complete the settle time
     - 0, 1 and 2
   * - Earliest ``abt_done_valid`` for s
     - 4

A ready abort is picked from a registered vector and posted one cycle later,
so ``abt_done_valid`` for s follows the last of its idle samples by at least
two cycles, and by more when other aborts are posted first (one per cycle).
A unit that needs a second register on either path must not be connected
until ``SETTLE_CYCLES`` covers it. The bound checker of the abort unit
asserts that no completion is posted unless every ``busy`` bit of its
schedule was low in its settle window.

Resolver arrays
---------------

Every resolver array that spans more than one macro follows the array rule:
the vertex table (18 macros), the edge RAM (34 macros), the counter banks
(16 copies of 4 macros) and the two banks of the completion queue (10 macros
each). Loader writes to the vertex table and the edge RAM enter the same
input flops as the reads. The walker holds in each cycle that the loader
uses, and completions wait in the arrival buffer while the loader writes the
vertex table, so the two never meet. Loader counter writes are delayed to
the slot of the edge that the walker held back.

``rsv_release`` has no output register. Its valid is the zero test of the
update stage, and its schedule and vertex come straight from that stage's
flops. The dispatcher takes all three into flops in the same cycle through a
few gates, so the register sits on the dispatcher's side of the port.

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
