=======================
Murdo-COE design review
=======================

The plan was reviewed before any design work by reviewers who had no part in
it and worked only from the requirements and the plan. Each finding below is
a concrete case that broke the plan, with its severity, the fix that the
design now carries and the test or run that covers it. Rows DR-01 to DR-17
come from the first review and rows R2-01 to R2-06 from a second review of
the fixed plan. Rows T-01 to T-05 come from a review of the timing changes
to the plan, and rows T-06 to T-08 from a review of the receive data port
and dispatcher pick changes. A covering test marked planned is not written yet. Test files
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
     - ``dv/tests/unit/recv``: a duplicate SND_RDY inside and after the
       matcher latency leaves the second receive posted.
       ``dv/tests/top/test_top_protocol.py`` (``duplicate_ack_and_snd_rdy``)
       and ``dv/tests/top/test_top_races.py``
       (``duplicate_snd_rdy_gap_sweep``, gaps of 1 and 3 to 12 cycles and
       after the start).
   * - DR-02
     - A dropped RCV_RDY lets SND_RDY match receive R1 silently. An ACK for
       R2 is then dropped as a conflict, and a later ACK naming R3 starts
       R3 while the earlier-posted R2 waits, so data lands in the wrong
       buffer. An ACK overtaking a SND_RDY inside the engine does the same.
     - High
     - SND_RDY and ACK from one peer reach the matcher in arrival order,
       and the receive slot in an ACK is only a hint.
     - ``dv/tests/unit/recv``: an ACK starts the earliest receive whatever
       slot it names. ``make model`` checks the hint rule.
       ``dv/tests/top/test_top_protocol.py`` (``dr02_ack_order``).
   * - DR-03
     - Operand data was handed over in request order while beats of two
       pieces could interleave, so the datapath waited for an operand held
       behind beats it could not take.
     - High
     - The datapath reads the operand by chunk and beat, gated by the count
       of arrived beats, and responses are contiguous per work request.
     - ``dv/tests/unit/mover``: twelve reduce pieces of two schedules
       answered in reverse order. ``dv/tests/top/test_top_recv_data.py``
       (``reduce_fp32_reverse_pieces``) and
       ``dv/tests/top/test_top_errors.py`` (``abort_reverse_pieces_rerun``,
       an ABORT in mid-stream and an immediate rerun).
   * - DR-04
     - Plain receive beats went straight to the write channel. A beat of
       read B in the middle of read A's write burst stalls the receive
       stream with A's remaining beats behind it, a deadlock.
     - High
     - RDMA reads of at most 2 KB that never cross a 2 KB local boundary,
       contiguous responses by the transport contract, and one write burst
       per response.
     - ``dv/tests/unit/mover``: 120 plain receives with random gaps and write
       back-pressure. ``dv/tests/top/test_top_recv_data.py``
       (``plain_receives_several_peers``, with write back-pressure).
   * - DR-05
     - Single-port counter banks need a read and a write per update, so
       successors that share a bank run at half rate and miss n + 8.
     - Medium
     - Every counter bank gives one read and one write per cycle.
     - ``dv/tests/unit/resolver``: same-bank successor patterns, n + 7 cycles
       measured.
   * - DR-06
     - An abort completed while one of its completions still sat in the
       shared queue. A rerun advanced the epoch, and the stale completion
       then released successors early and rewrote a link entry in use,
       hanging another schedule.
     - High
     - The drain counts queued and walking completions and handed-out
       descriptors, walks stop at the next edge, and every queued
       completion carries its epoch and is dropped when stale.
     - ``dv/tests/unit/resolver``: abort and immediate rerun while another
       schedule walks a 4,096-successor vertex.
       ``dv/tests/top/test_top_errors.py``
       (``dr06_abort_rerun_during_long_walk``): a copy chain aborted while
       its completion waits behind two 4,096-successor walks and rerun at
       once, with every copy run once and in order.
       ``dv/tests/top/test_top_host.py`` (``abort_run_same_doorbell``,
       ``abort_run_sweep``, ``abort_run_drain_edge``): a RUN posted behind
       the ABORT of a reduce receive with 64 operand reads outstanding
       completes BUSY while the abort drains, and a RUN taken once the
       abort has completed runs bit-exact.
   * - DR-07
     - A work request timeout freed the tag and credit while the transport
       still owned the request. Its late beats landed in the next owner's
       buffer and its late completion ended that read early. Credits
       reloaded while requests were out added to them.
     - High
     - A timed-out entry becomes an orphan whose beats and completion are
       discarded, only the real completion frees the tag and credit, and
       credits load only while nothing is outstanding.
     - ``dv/tests/unit/xport``: a completion delayed past the timeout, then
       its late beats and completion are discarded and only then free
       the tag and credit.
   * - DR-08
     - Chunks reserved for reduce pieces whose RDMA reads were not yet
       issued were left out of the abort drain and leaked. Repeated aborts
       leaked the whole buffer, after which not even a ring fetch ran.
     - High
     - Chunks carry their schedule and count in the drain. Chunks without a
       read in flight are freed at once, the rest at their read's
       completion.
     - ``dv/tests/unit/mover``: 144 failed reserved chunks freed, then 64
       reads still fit. ``dv/tests/top/test_top_errors.py``
       (``dr08_operand_error_waiting_pieces``): 19 runs aborted by SLVERR on
       an operand read, in which 65 pieces held a chunk but no RDMA read
       behind 2 bulk credits, then the same schedule and a 256 KiB reduce
       with 64 reads outstanding both complete bit-exact.
       ``abort_posted_prefetch_repeated`` does the same after 9 ABORTs of
       an unmatched receive with 72 prefetched operand pieces in all.
   * - DR-09
     - The hashed indexes had no behaviour for a full set. Waiting
       deadlocks the receive control path because the freeing FIN_ACK sits
       behind the waiting insert, and skipping blinds the double-match
       check.
     - High
     - Two hash choices, 4-way sets at most half full at 4,096 keys, a
       stash, and an insert that still finds no room aborts the owning
       schedule. Never wait, never skip.
     - ``dv/tests/unit/hash_index``: 4,096 live keys under churn and
       adversarial colliding keys. ``dv/tests/top/test_top_closure.py``
       (``index_full_send``, ``index_full_receive``,
       ``index_full_send_matched``, ``index_full_send_peer``): the send
       envelope, receive started and send matched indexes each get 17
       operations whose keys share both set numbers of the specified
       hashes (unmatched sends, receives started by injected SND_RDYs, and
       sends matched by injected RCV_RDYs from 17 ranks). No 17 keys of the
       send peer index share both sets, so it gets 21 unmatched sends whose
       keys fill one set of bank 0, two sets of bank 1 and the stash. Each
       aborts its own schedule with INDEX_FULL while another schedule runs
       to completion, and 16 such keys fit. The index model predicts every
       outcome in the stored order and in 64 shuffled ones, and
       ``dv/tests/model/test_index_model.py`` checks the model against the
       specification's reference values.
   * - DR-10
     - A post waiting for a sequence quarter or a store entry blocked the
       single post path for every schedule, and could deadlock schedules
       whose senders needed the blocked posts.
     - Medium
     - Sequence numbers and quarter counts per communicator, 24 bits wide,
       and a receive that cannot be posted goes back to the dispatcher.
     - ``dv/tests/unit/matcher`` (quarter hand-back, and
       ``full_store_handed_back``, where posts into a full store go back
       within 8 cycles while decisions go on) and ``dv/tests/unit/dispatch``
       (``hand_backs_every_cycle``). ``dv/tests/quad/test_quad_wildcard.py``
       posts wildcard and exact receives of running collectives through the
       shared post path on four engines. ``dv/tests/top/test_top_closure.py``
       (``store_full_hand_back``): 513 ANY_TAG receives on one communicator
       post 512, another schedule's exact receive and send run to completion
       meanwhile, and the last receive is posted once a match frees an entry.
   * - DR-11
     - 64 reads of 1 KB at 640 cycles of latency supply about 0.79 beats
       per cycle, under the 0.9 target.
     - High
     - Reads of 2 KB into a 128 KB buffer of 64 chunks, one per read ID.
     - ``dv/tests/unit/mover``: 1.000 beats per cycle streaming at 640-cycle
       latency. ``dv/tests/top/test_top_recv_data.py`` throughput cases:
       0.986 beats per cycle with a transport latency of 640 to 700 cycles,
       1.000 with 16 to 32 cycles.
   * - DR-12
     - The same fault as DR-04. One-beat write bursts would cap writes at
       64 tags per 640 cycles, about 0.1 beats per cycle.
     - High
     - As DR-04
     - ``dv/tests/top/test_top_recv_data.py`` throughput cases measure the
       write channel beside the receive stream: 0.986 and 1.000 beats per
       cycle at the two transport latencies.
   * - DR-13
     - One single-port link RAM shared by the ready queues and the
       completion queue needs four accesses per vertex and caps NOP trees
       at 0.25 updates per cycle, against 0.8.
     - High
     - Separate ready and completion link RAMs, each taking an enqueue and a
       dequeue per cycle.
     - ``dv/tests/unit/resolver``: 8 schedules of in-degree-1 NOP trees,
       0.806 updates per cycle.
   * - DR-14
     - Finding the oldest of 512 store matches by sequence number takes
       about 9 stages, so back-to-back decisions replay, giving one
       decision per 12 cycles and 29 cycles of latency.
     - High
     - The store is kept in posting order, so the oldest match is a
       priority encode.
     - ``dv/tests/unit/matcher``: ``rate_at_capacity_with_wildcards`` (4,096
       posted, 397 wildcards, one decision per 4 cycles, 5 to 8 cycles of
       latency) and ``any_source_hot_tag_rate`` (ANY_SOURCE receives on one
       tag, requests from 63 ranks, at most 8 cycles).
       ``dv/tests/quad/test_quad_wildcard.py`` (``wildcard_before_specific``):
       on four engines, an ANY_SOURCE receive posted before a specific receive
       with the same tag takes the message that arrives first.
       ``make formal`` (``store_order``) proves that a store lookup returns
       the earliest eligible entry, and (``matcher_latency``) that a match
       request is decided within 24 cycles.
   * - DR-15
     - Two banks of 2,048 sets with 2 ways overflow about 115 exact
       envelopes into the store under churn, so store demand peaks near 600
       entries, over 512.
     - Medium
     - Two banks of 1,024 sets with 4 ways, the same number of ways.
     - ``dv/tests/unit/matcher``: ``churn_with_wildcards``, 40,000 cycles
       at about 4,000 live receives with 10% wildcards, store high-water
       mark 406 of 512. ``dv/tests/quad/test_quad_wildcard.py``
       (``wildcard_exchange``): ANY_SOURCE, ANY_TAG and fully wildcard
       receives beside exact ones in a neighbor exchange on four engines.
       It posts a few receives and does not approach the store's capacity.
   * - DR-16
     - A root vertex plus block rounding let only 51 schedules of 256
       operations load out of 64.
     - Medium
     - The root is not a vertex, vertex blocks of 16 and edge blocks of 64,
       and 1,088 blocks of each.
     - ``dv/tests/unit/loader`` and ``dv/tests/top``
       (``capacity_64_schedules``, ``capacity_uneven``).
   * - DR-17
     - With the operand read issued only with its piece, a transport that
       answers faster than memory stalls the receive stream at the start of
       every transfer, down to about 0.76 beats per cycle.
     - Medium
     - A reduce receive prefetches the operands of its first 8 pieces when
       posted, with prefetch limited to half the buffer.
     - ``dv/tests/top/test_top_recv_data.py`` (``throughput_*_long`` and
       ``throughput_*_short``). The port also holds the first beat of each
       reduce response until its operand is in, so the wait for the first
       operand (about 700 cycles with a short transport latency) falls before
       the first accepted beat. The rate is 0.986 beats per cycle with a long
       transport latency and 1.000 with a short one.
   * - R2-01
     - Pending control messages leave in no fixed order. A SND_RDY or ACK
       that leaves after its send has finished, or a RCV_RDY that leaves
       after its receive has started, lets one send be matched twice.
     - High
     - Cancel a send's pending SND_RDY and ACK when its FIN arrives, and a
       receive's pending RCV_RDY when its transfer starts. Checked in the
       message-level Murphi model.
     - ``make model`` (rule ``CANCEL_ON_FIN``) and ``dv/tests/unit/send`` (an
       owed SND_RDY or ACK is cancelled by FIN).
       ``dv/tests/top/test_top_wildcard.py`` (``ack_after_fin_ack_cancelled``,
       ``rcv_rdy_held_at_start``) and ``dv/tests/top/test_top_races.py``
       (``wildcard_posted_while_announced``, ``rcv_rdy_after_fin_cancelled``):
       an ACK, SND_RDY or RCV_RDY still owed when its transfer starts or its
       FIN arrives never leaves.
   * - R2-02
     - Overlapping or gapped successor spans passed validation. An overlap
       counts an edge twice and releases a vertex early, and a gap leaves a
       vertex that never reaches zero.
     - High
     - The format requires the spans to tile the edge array in order, and
       the loader rejects anything else with BAD_SPAN.
     - ``dv/tests/unit/loader`` and ``dv/tests/top`` (``loader_rejections``:
       overlapping spans and an edge in no span give BAD_SPAN).
   * - R2-03
     - Sends with one key overflow the hashed index of unmatched sends. 64
       sends to one peer on one communicator share a key, fill both 4-way
       sets and the stash, and abort an ordinary schedule.
     - High
     - One index entry per distinct key, holding the head and tail of a
       doubly linked list of send slots in a per-slot link RAM, as the
       matcher bins do.
     - ``dv/tests/unit/send``: 64 sends to one peer with different tags and
       with one tag, no index full.
   * - R2-04
     - An abort never completes when the peer has already freed its slot,
       because the aborting side waits for a FIN or FIN_ACK that will never
       come.
     - High
     - During an abort a slot is freed once its own work requests, AXI
       transactions and owed messages have drained, without waiting for
       FIN or FIN_ACK, and its generation advances.
     - ``dv/protocol/run.sh`` with aborts (runs past five minutes and is not
       part of ``make model``), ``dv/tests/unit/recv`` and
       ``dv/tests/unit/send`` abort cases. ``dv/tests/top/test_top_races.py``
       (``receive_timeout_after_peer_send_freed``,
       ``send_aborted_before_peer_fin``): a started receive whose send the
       peer freed ends by its run timeout, and an aborted send is freed
       before its FIN, which then arrives stale.
   * - R2-05
     - After a reset, traffic from before the reset is accepted as
       belonging to new transfers, because slots restart with the same
       generations.
     - High
     - An engine reset must come with a flush of its outstanding requests in
       the transport and the memory system, and the upper 4 generation bits
       come from the INCARNATION register, which software changes after
       every reset.
     - ``dv/tests/unit/recv`` and ``dv/tests/unit/send`` check the
       INCARNATION bits of generations. ``dv/tests/top/test_top_reset.py``
       (``stale_after_reset``, ``stale_with_new_traffic``): a peer's
       SND_RDY, RCV_RDY, ACK, FIN and FIN_ACK and an RDMA read response
       from before the reset arrive at release, and again while a new run
       holds the same slot numbers. Each is dropped and counted, nothing
       is written, and the new run completes with correct data.
   * - R2-06
     - Bulk reads can take every work request tag, so control messages
       cannot be sent and the protocol stalls.
     - High
     - Separate control and bulk tag pools (64 and 192 tags), with each
       class's credits capped at its pool size.
     - ``dv/tests/unit/xport``: all 64 control tags usable while reads that
       never complete hold the 192 bulk tags, and credits clamped to
       the pools.
   * - T-01
     - A slot's owed work moves into RAM, with a queued mark and queues
       whose stale entries are skipped at the head. A FIN that becomes owed
       while the head check reads the same slot sees the mark set and
       queues nothing, and the head check's write then clears the mark or
       the owed FIN, so FIN never leaves and both runs time out. A slot
       freed and reused while its stale entry is queued is queued twice or
       skipped. A free list hands a slot freed twice to two owners.
     - High
     - Every setter of owed work and the head check are operations of one
       read-modify-write pipeline of the slot word, with the three writes
       that a read cannot see forwarded into its update stage. The queued
       mark survives a free and a reuse, an entry serves whoever holds the
       slot when it reaches the head, and a head check requeues its slot
       while the slot still owes. A slot returns to the free stack only
       from the write that frees it.
     - ``dv/tests/unit/recv``: ``test_fin_owed_around_head_check`` (the
       last write response, which makes FIN owed, at offsets of -12 to
       +12 cycles from the return of control credit that lets the head
       check run), ``test_abort_and_reuse_with_queued_entry`` (three aborts
       and reuses of a slot whose entry waits with no control credit, then
       one RCV_RDY for its last owner). Assertions in
       ``dv/sva/recv_checker.sv``: an owing slot is queued
       (``a_owing_queued``), a slot is queued at most once
       (``a_owe_once``, ``a_drain_queued``, ``a_issue_once``), no queue
       passes 4,096 entries (``a_free_count``, ``a_owe_count``,
       ``a_issue_count``), and no slot is free twice (``a_free_once``,
       ``a_post_from_free``).
   * - T-02
     - With the operation RAM's address and read data registered, the next
       head of a queue is known only some cycles after its pick. A second
       pick of the same queue in the next cycle dispatches the same vertex
       twice, and an append behind the vertex being popped is lost.
     - High
     - No queue is picked again until its pop has passed P3, and its new
       head is written in P4 before the next pick reads it. The queue is
       empty only if the popped head is still its tail at the head write.
       An append in R3 behind a head whose pop is in P1 to P4 is forwarded
       to that pop as its next head. Each queue gives one pop every 4
       cycles and the dispatcher one per cycle over different queues.
     - ``dv/tests/unit/dispatch``: ``append_while_popped`` (releases with
       gaps of 0 to 6 cycles into one queue while it is popped, both
       forwarding paths reached), ``pops_across_queues_every_cycle``
       (0.999 picks per cycle over 32 queues), ``single_queue_pop_rate``
       (0.250 pops per cycle from one queue), and the assertion
       ``a_once_per_run`` in ``dv/sva/dispatch_checker.sv`` in every test.
       ``dv/tests/top/test_top_closure.py``
       (``ready_queue_append_while_popped``): releases of NOPs and copies
       appending into the LOCAL queue while it is popped, alone and beside
       a second schedule, at the top level.
   * - T-03
     - A gate on the first beat of each response does not keep 0.9 beats
       per cycle when a receive is posted well before its send. Its
       prefetched pieces flow at once, and the first piece whose operand
       read starts at the match stalls the stream for most of a memory
       latency, giving about 0.80 beats per cycle.
     - Medium
     - The chunks of a receive's prefetched pieces stay closed at the port
       until the operand of its first later piece is in. The hold is
       dropped when the receive has no later piece and when its sequencer
       makes no progress for 32 cycles.
     - ``dv/tests/top/test_top_recv_data.py``: the ``*_early`` throughput
       cases post the send 1,000 cycles after the receive, on both variants
       and at both transport latencies. The first beat then waits about 660
       cycles with the short latency, and the stream then runs at 1.000 beats
       per cycle (0.986 with the long latency).
       ``dv/tests/top/test_top_rate.py`` (``ahead_1000_*``, ``ahead_0_*``
       on both variants) posts the send 1,000 cycles after the receive and
       as its RCV_RDY leaves.
   * - T-04
     - A response held by the gate whose operand read ends in SLVERR waits
       forever. Responses of other schedules queue behind it, time out and
       abort, and the owning schedule's abort never completes.
     - High
     - The gate opens when the operand read has failed, when the tag has
       timed out or is not outstanding, and when the schedule is aborting.
       Beats of a failed operand are taken and written with no byte
       enabled, and the others are discarded.
     - ``dv/tests/top/test_top_recv_data.py`` (``reduce_operand_slverr``,
       ``reduce_operand_slverr_first_piece``, ``reduce_operand_slverr_other``
       on both variants) and ``dv/tests/top/test_top_errors.py``
       (``reduce_read_errors``, ``dr08_operand_error_waiting_pieces``,
       ``reduce_transport_errors``, ``abort_reverse_pieces_rerun``) on
       COE-A. ``dv/tests/top/test_top_gate.py`` (``held_operand_slverr``,
       ``held_wr_timeout``, ``held_host_abort``): a held reduce response
       with another schedule's response queued behind it.
   * - T-05
     - With registered copies of the aborting flags, a unit picks or
       releases work of a schedule in the cycle after the abort unit has
       counted that schedule's work as zero. The error completion is then
       posted while a vertex still goes on to post or write, and a rerun
       meets the leftover work.
     - High
     - Every unit counts work from its pick or release stage, registers the
       aborting flags at most once and lets its busy output lag its work by
       at most one register. The abort unit registers the busy vectors and
       completes an abort only after three idle samples taken while the
       schedule is aborting, which covers the longest copy path. The
       resolver registers its flags and its busy output once.
     - ``dv/tests/unit/abort`` (``abort_around_last_release``): an abort in
       each cycle from four before to four after the run done of its
       schedule, a unit that picks in the first aborting cycle and stays
       busy for one to three cycles, and a rerun at once. The abort
       checker's ``a_done_after_settle`` asserts that no completion is
       posted while a busy bit of its schedule was set in the settle
       window. ``dv/tests/unit/resolver`` (``abort_and_rerun_beside_wide_walk``)
       and ``dv/tests/top/test_top_errors.py`` and
       ``dv/tests/top/test_top_host.py`` (abort and rerun cases), and
       ``dv/tests/top/test_top_closure.py`` (``abort_sweep_last_pick``): an
       ABORT in every cycle around the picks of a schedule's last ready
       vertex with a RUN behind it, checking that nothing of the aborted
       run is posted after its ABORTED completion.
   * - T-06
     - With a register slice at ``s_axis_rxd``, a one-beat response held in
       the slice for its operand sees its read completed, its credit
       returned and its tag reissued to a read of another schedule before
       it is judged. It is then written as that read's data, or dropped and
       its receive never finishes.
     - High
     - No slice. A first beat is taken only when its tag's registered open
       bit allows it, and keep or drop is decided from the tag's state in
       the cycle after the handshake, before a completion can free the tag.
     - ``dv/tests/top/test_top_gate.py`` (``prompt_completion_one_beat``,
       ``prompt_completion_two_beats``, both variants): the completion is
       offered one cycle after the last beat, the tag goes at once to a
       read of a second schedule that holds every other bulk tag, m_axi W
       is held back and the operand chunk is still closed.
       ``dv/tests/unit/xport`` (``test_gate_tag_reissue``), and the
       transport checker's ``a_gate_bits`` and ``a_alloc_not_sent``.
   * - T-07
     - Beats taken into a slice ahead of a closed gate start the measured
       rate window before the operand has arrived, about 0.77 beats per
       cycle with the receive posted early or a fast transport.
     - Medium
     - The gate stays at the port as a lookup of one registered open bit
       per tag and one gate into the registered ready. Each bit is computed
       from the next state of the chunk flags and the table's marks, so it
       opens in the same cycle as the old chunk lookup. It is the engine's
       only input-to-output path, and ``make synth`` fails on any other.
     - The rate cases of ``dv/tests/top/test_top_rate.py`` and
       ``dv/tests/top/test_top_recv_data.py`` on both variants (1.000 at a
       transport latency of 16 to 32 cycles, 0.986 at 640 to 700).
       ``make synth BLOCK=mdo_xport``: the gate path has +119.5 ps before
       placement.
   * - T-08
     - Passing over a busy schedule without charging the pick to anyone
       makes shares follow index order. With five deep queues of weights
       8, 1, 1, 1 and 8, the last weight-8 schedule gets 14% of the picks
       where its weight gives 42%. Holding the class for a busy candidate
       instead caps eight schedules of weight 4 at 0.25 picks per cycle.
     - Medium
     - Each schedule has a credit per class, loaded with its weight at the
       start of a round. A pick takes the first schedule after the last one
       picked that has ready work, is not busy with its previous pop and
       has credit, and charges it one credit. A new round starts only when
       no ready schedule has credit. Each class keeps its candidate in a
       register a cycle ahead, worked out both as if the current candidate
       is taken and as if not.
     - ``dv/tests/unit/dispatch`` (``equal_weights_one_pop_per_cycle``:
       1.000 picks per cycle; ``shares_over_10000_picks``: within 0.2% of
       the weights; ``longest_wait_from_ready``; ``weighted_round_robin``
       and ``transfer_limit`` pick by pick against the model's rounds), and
       the dispatch checker's ``a_pick_charged`` and ``a_round_spent``.
