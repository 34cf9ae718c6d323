=======================
Murdo-COE design review
=======================

The plan was reviewed before any design work by reviewers who had no part in
it and worked only from the requirements and the plan. Each finding below is
a concrete case that broke the plan, with its severity, the fix that the
design now carries and the test or run that covers it. Rows DR-01 to DR-17
come from the first review and rows R2-01 to R2-06 from a second review of
the fixed plan. A covering test marked planned is not written yet. Test files
are under ``dv/tests`` and run with ``make test``. The protocol model runs
with ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 33 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A send is announced twice. The first SND_RDY matches one receive.
       The second removes another receive from the matcher and only then
       fails the started-transfer check, so that receive is lost. Checking
       earlier without forwarding lets the duplicate start a second
       transfer instead.
     - High
     - Check the started index before the matcher decision, forward from
       SND_RDY and ACK messages still in the pipeline for the same peer,
       send slot and generation, and let only a passing message issue a
       removing decision.
     - ``top/test_protocol_races.py`` with the duplicate inside and after
       the matcher latency (planned)
   * - DR-02
     - A dropped RCV_RDY lets SND_RDY match receive R1 silently. An ACK for
       R2 is then dropped as a conflict, and a later ACK naming R3 starts
       R3 while the earlier-posted R2 waits, so data lands in the wrong
       buffer. An ACK overtaking a SND_RDY inside the engine does the same.
     - High
     - SND_RDY and ACK from one peer reach the matcher in arrival order,
       and the receive slot in an ACK is only a hint.
     - ``top/test_protocol_races.py`` with this sequence (planned), and the
       same trace in ``make model`` (planned)
   * - DR-03
     - Operand data was handed over in request order while beats of two
       pieces could interleave, so the datapath waited for an operand held
       behind beats it could not take.
     - High
     - The datapath reads the operand by chunk and beat, gated by the count
       of arrived beats, and responses are contiguous per work request.
     - ``top/test_reduce_recv.py`` with two reduce receives answered in
       reverse piece order (planned)
   * - DR-04
     - Plain receive beats went straight to the write channel. A beat of
       read B in the middle of read A's write burst stalls the receive
       stream with A's remaining beats behind it, a deadlock.
     - High
     - RDMA reads of at most 2 KB that never cross a 2 KB local boundary,
       contiguous responses by the transport contract, and one write burst
       per response.
     - ``top/test_recv_stream.py`` with many plain receives from several
       peers, random gaps and write back-pressure (planned)
   * - DR-05
     - Single-port counter banks need a read and a write per update, so
       successors that share a bank run at half rate and miss n + 8.
     - Medium
     - Every counter bank gives one read and one write per cycle.
     - ``unit/test_resolver.py`` with same-bank successor patterns,
       measuring n + 8 (planned)
   * - DR-06
     - An abort completed while one of its completions still sat in the
       shared queue. A rerun advanced the epoch, and the stale completion
       then released successors early and rewrote a link entry in use,
       hanging another schedule.
     - High
     - The drain counts queued and walking completions and handed-out
       descriptors, walks stop at the next edge, and every queued
       completion carries its epoch and is dropped when stale.
     - ``top/test_abort.py`` with abort and immediate rerun while another
       schedule walks a 4,096-successor vertex (planned)
   * - DR-07
     - A work request timeout freed the tag and credit while the transport
       still owned the request. Its late beats landed in the next owner's
       buffer and its late completion ended that read early. Credits
       reloaded while requests were out added to them.
     - High
     - A timed-out entry becomes an orphan whose beats and completion are
       discarded, only the real completion frees the tag and credit, and
       credits load only while nothing is outstanding.
     - ``top/test_transport.py`` with a completion delayed past the
       timeout, then delivered with its data (planned)
   * - DR-08
     - Chunks reserved for reduce pieces whose RDMA reads were not yet
       issued were left out of the abort drain and leaked. Repeated aborts
       leaked the whole buffer, after which not even a ring fetch ran.
     - High
     - Chunks carry their schedule and count in the drain. Chunks without a
       read in flight are freed at once, the rest at their read's
       completion.
     - ``top/test_abort.py`` with SLVERR on an operand read while later
       pieces wait for bulk credit, repeated past 64 chunks, then a normal
       run (planned)
   * - DR-09
     - The hashed indexes had no behaviour for a full set. Waiting
       deadlocks the receive control path because the freeing FIN_ACK sits
       behind the waiting insert, and skipping blinds the double-match
       check.
     - High
     - Two hash choices, 4-way sets at most half full at 4,096 keys, a
       stash, and an insert that still finds no room aborts the owning
       schedule. Never wait, never skip.
     - ``unit/test_hash_index.py`` at 4,096 live adversarial keys, and the
       abort path in ``top/test_abort.py`` (planned)
   * - DR-10
     - A post waiting for a sequence quarter or a store entry blocked the
       single post path for every schedule, and could deadlock schedules
       whose senders needed the blocked posts.
     - Medium
     - Sequence numbers and quarter counts per communicator, 24 bits wide,
       and a receive that cannot be posted goes back to the dispatcher.
     - ``top/test_matching.py`` with the store full of wildcards on one
       communicator while another schedule runs to completion (planned)
   * - DR-11
     - 64 reads of 1 KB at 640 cycles of latency supply about 0.79 beats
       per cycle, under the 0.9 target.
     - High
     - Reads of 2 KB into a 128 KB buffer of 64 chunks, one per read ID.
     - ``top/test_throughput.py`` on both variants (planned)
   * - DR-12
     - The same fault as DR-04. One-beat write bursts would cap writes at
       64 tags per 640 cycles, about 0.1 beats per cycle.
     - High
     - As DR-04
     - ``top/test_throughput.py``, which also checks the write channel
       rate (planned)
   * - DR-13
     - One single-port link RAM shared by the ready queues and the
       completion queue needs four accesses per vertex and caps NOP trees
       at 0.25 updates per cycle, against 0.8.
     - High
     - Separate ready and completion link RAMs, each taking an enqueue and a
       dequeue per cycle.
     - ``unit/test_resolver.py`` throughput with 8 schedules of in-degree-1
       NOP trees (planned)
   * - DR-14
     - Finding the oldest of 512 store matches by sequence number takes
       about 9 stages, so back-to-back decisions replay, giving one
       decision per 12 cycles and 29 cycles of latency.
     - High
     - The store is kept in posting order, so the oldest match is a
       priority encode.
     - ``unit/test_matcher.py`` rate and latency with ANY_SOURCE receives
       on one tag and back-to-back headers from several ranks (planned)
   * - DR-15
     - Two banks of 2,048 sets with 2 ways overflow about 115 exact
       envelopes into the store under churn, so store demand peaks near 600
       entries, over 512.
     - Medium
     - Two banks of 1,024 sets with 4 ways, the same number of ways.
     - ``unit/test_matcher.py`` at 4,096 posted receives with 10% wildcards
       under churn, recording the store's high-water mark (planned)
   * - DR-16
     - A root vertex plus block rounding let only 51 schedules of 256
       operations load out of 64.
     - Medium
     - The root is not a vertex, vertex blocks of 16 and edge blocks of 64,
       and 1,088 blocks of each.
     - ``top/test_load.py`` with 64 schedules of 256 operations and 1,024
       edges, and uneven sizes summing to the totals (planned)
   * - DR-17
     - With the operand read issued only with its piece, a transport that
       answers faster than memory stalls the receive stream at the start of
       every transfer, down to about 0.76 beats per cycle.
     - Medium
     - A reduce receive prefetches the operands of its first 8 pieces when
       posted, with prefetch limited to half the buffer.
     - ``top/test_throughput.py`` with short and long transport latency
       (planned)
   * - R2-01
     - Pending control messages leave in no fixed order. A SND_RDY or ACK
       that leaves after its send has finished, or a RCV_RDY that leaves
       after its receive has started, lets one send be matched twice.
     - High
     - Cancel a send's pending SND_RDY and ACK when its FIN arrives, and a
       receive's pending RCV_RDY when its transfer starts. Checked in the
       message-level Murphi model.
     - ``make model`` (``dv/protocol/rendezvous.m``), and the counterexample
       in ``top/test_protocol_races.py`` (planned)
   * - R2-02
     - Overlapping or gapped successor spans passed validation. An overlap
       counts an edge twice and releases a vertex early, and a gap leaves a
       vertex that never reaches zero.
     - High
     - The format requires the spans to tile the edge array in order, and
       the loader rejects anything else with BAD_SPAN.
     - ``top/test_load.py`` with overlapping, gapped and short spans
       (planned)
   * - R2-03
     - Sends with one key overflow the hashed index of unmatched sends. 64
       sends to one peer on one communicator share a key, fill both 4-way
       sets and the stash, and abort an ordinary schedule.
     - High
     - One index entry per distinct key, holding the head and tail of a
       doubly linked list of send slots in a per-slot link RAM, as the
       matcher bins do.
     - ``top/test_protocol_races.py`` with 4,096 sends to one peer and tag
       (planned)
   * - R2-04
     - An abort never completes when the peer has already freed its slot,
       because the aborting side waits for a FIN or FIN_ACK that will never
       come.
     - High
     - During an abort a slot is freed once its own work requests, AXI
       transactions and owed messages have drained, without waiting for
       FIN or FIN_ACK, and its generation advances.
     - ``make model`` with aborts (``dv/protocol/rendezvous.m``), and
       ``top/test_abort.py`` (planned)
   * - R2-05
     - After a reset, traffic from before the reset is accepted as
       belonging to new transfers, because slots restart with the same
       generations.
     - High
     - An engine reset must come with a flush of its outstanding requests in
       the transport and the memory system, and the upper 4 generation bits
       come from the INCARNATION register, which software changes after
       every reset.
     - ``top/test_reset.py`` with stale messages from a peer after a reset
       in mid-traffic (planned)
   * - R2-06
     - Bulk reads can take every work request tag, so control messages
       cannot be sent and the protocol stalls.
     - High
     - Separate control and bulk tag pools (64 and 192 tags), with each
       class's credits capped at its pool size.
     - ``top/test_transport.py`` with bulk credits set above the bulk pool
       and control traffic under full bulk load (planned)
