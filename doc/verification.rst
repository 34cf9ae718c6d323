======================
Murdo-COE verification
======================

The engine is verified in simulation against a transaction-level reference
model written from the interface specification. Every bench runs on Verilator
under cocotb, with the SystemVerilog checkers of ``dv/sva`` bound into the RTL,
assertions on and random initial state. A bench fails on the first assertion
that fires, on a mismatch against its model, or on a watchdog time-out.

Testbench
=========

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Part
     - Files
     - Contents
   * - Reference model
     - ``dv/model``
     - The engine at its ports: registers, handles and commands, load checks,
       dependency release, the rendezvous protocol, the hashed indexes,
       completion rings, interrupt coalescing and reduction numerics. It is
       written from the specification alone.
   * - Unit benches
     - ``dv/tests/unit/<unit>``
     - One bench per unit, each against a Python model of the unit or an
       independent implementation, with the unit's bound checker.
   * - Single-engine top
     - ``dv/tests/top``, ``dv/lib/mdo_env.py``, ``dv/lib/mdo_transport.py``
     - ``mdo_coe_top`` with cocotbext-axi on every AXI port, a host memory
       model with set latencies, injected error responses and, on request,
       read data interleaved between IDs, and a transport model that
       emulates peer ranks.
   * - Random stress
     - ``dv/tests/top/stress_bench.py``, ``dv/tests/top/test_top_stress.py``
     - Seeded random traffic on the single-engine top: several schedules at
       once with random weights and limits, each a random graph of every
       operation kind against three emulated peers, random latencies and
       back-pressure on every port, and in some seeds one fault. Every
       schedule runs two or three times.
   * - Four-rank top
     - ``dv/tests/quad``, ``dv/tb/mdo_quad_top.v``, ``dv/lib/mdo_fabric.py``
     - Four engines joined by a Python fabric that runs whole collectives.
   * - Checkers
     - ``dv/sva/<unit>_checker.sv``, ``dv/sva/top_checker.sv``
     - Concurrent assertions on handshakes, FIFOs and invariants, bound into
       each unit and at the top-level ports.
   * - Cover points
     - ``dv/sva/<unit>_cover.sv``, ``dv/sva/top_cover.sv``,
       ``dv/sva/engine_cover.sv``
     - The cover points of the test plan below, as SVA ``cover property``
       statements bound into the same modules.

Results are checked as follows.

* Memory contents and completion ring entries are compared with the
  reference model after every run. The transaction order on ``m_axi`` is
  not compared, because the specification leaves it free.
* Every control message on the transport streams is checked by the protocol
  scoreboard (``dv/model/protocol.py``) against the rules of the
  specification, and the drop counters against the drops it predicts.
* Reductions are compared bit for bit with NumPy and ml-dtypes (BF16, FP8) and
  with softfloatpy (FP16, FP32, FP64).
* Collectives on the four-rank top are compared with the collective model
  (``dv/model/collective.py``) and with NumPy.
* Interrupt messages are compared with the due points that the coalescing
  model (``dv/model/interrupts.py``) derives from the completion write
  responses seen at the port. Every due point needs a message of its own,
  written no earlier than one cycle before it. The bench also requires the
  write within 64 cycles of the later of its due point, the write of the
  message before it and that write's response. The specification gives no
  such bound, so the 64 cycles are the bench's own, and they leave the engine
  free to hold a message until the one before it is answered.

Running
=======

``make test`` builds every model with Verilator line and user coverage and
runs every bench. Each simulation writes its own coverage file under
``build/coverage``. ``make coverage`` merges them per variant and reports the
lines and branches of the shipped RTL and the hits of every cover point. It
also writes the hits of each cover point to
``build/coverage/cover_points_<a or h>.txt`` and prints the points that were
not hit.

The host memory of every top-level bench answers reads and writes after a
fixed number of cycles that the bench chooses. ``MDO_READ_LATENCY`` and
``MDO_WRITE_LATENCY`` replace both, in cycles, and stretch the watchdog to
match, so you can run any bench against a slower memory. The cases
``test_top_host_slow_memory`` and ``test_top_reset_slow_memory`` run the
coalescing cases at 640 cycles and the abort sweep of ``abort_lost_then_rerun``
at 64 and 640 cycles, on both variants.

The capacity cases of ``top/test_top.py`` (``capacity_64_schedules``,
``capacity_uneven`` and ``space_exhaustion``) run at full size. You can set
``MDO_TOP_SCALE`` below 1 to shrink them for a quick run. At 0.25 the first
two load 16 schedules, 4,096 operations and 16,384 edges in all, and
``space_exhaustion`` skips its edge half with a warning.

To run one bench with coverage, set ``MDO_COVERAGE_DIR`` as ``make test``
does:

.. code-block:: sh

   MDO_COVERAGE_DIR=$PWD/build/coverage python -m pytest -p no:cacheprovider \
       "dv/tests/top/test_top_host.py::test_top_host[abort_64_reads]"
   make coverage

Random stress
-------------

A seed of the stress bench draws two to eight schedules of 8 to 32 vertices,
loaded at once with random WEIGHT and LIMIT values. The vertices are NOPs,
copies, sends, plain receives with a specific envelope, ANY_TAG and
ANY_SOURCE receives, reduce receives in a format and operator drawn from
those of the variant (a quarter of them in place), PUTs and GETs, joined by
random edges. Copies, sends and PUTs may read what a predecessor wrote. The
peers post their side of every transfer at random times, before or after the
engine. The seed also draws the host memory latencies, reordered or
interleaved read data, stalls on every ``m_axi`` channel, transport
latencies and back-pressure, the peers' pace and the window in which they
post, the control and bulk credits, and whether WR_TIMEOUT and RUN_TIMEOUT
are armed with values far beyond any wait of the bench, so that neither may
fire.

The seed number modulo 4 picks the fault of the first round: none, an
SLVERR on one beat of a copy source or reduce operand, an error completion
(with or without its data) for the first work request of a receive, PUT or
GET, or a host ABORT of one schedule at a random time, which in half of
these seeds holds a receive that cannot finish. The schedule with the fault
has no wildcard receive, so that its leftover peer sends cannot reach
another schedule. In the second round every schedule runs again without a
fault, after the peers have aborted what the first round left, and every
destination is refilled with its starting bytes.

Half of the seeds without a fault (seed modulo 8 is 4) run in pipelined
mode instead. Each schedule then runs three times on its own, and its next
run starts as soon as its last one has been checked, so runs of different
rounds and the last control messages of a run overlap the next run of
other schedules. These seeds have no wildcard receive, because a wildcard
receive of one round could take a send of another schedule's round.

After each round the bench checks the following.

* Every completion against the reference model. The schedule with the
  fault must end ABORTED with its error, except that a RUN met by its ABORT
  may also end OK. Every other schedule must end OK.
* Every byte of every area the schedules use, in host memory and in each
  peer's memory, against the bytes computed from the graph, including the
  gaps between regions. Reductions are computed by the reference model, so
  they are compared bit for bit. Only the destinations of a run that was
  aborted are left out.
* Each wildcard receive holds exactly one send of its group, and each send
  of the group landed once.
* No write strobe on ``m_axi`` falls outside a destination of some vertex or
  the completion ring.
* The protocol scoreboard, which also requires each GET piece and each PUT
  as the specification splits them, and the credit and tag rules of the
  transport model.

At the end the bench compares counters 0 to 3 with the model, requires
counters 6 and 7 to be 0 and STATUS.XPORT_IDLE to be set, and, in seeds
without a fault, compares counter 4 with the stale drops that the
scoreboard predicts. Counter 5 (unmatched drops) depends on timing and is
not checked. A seed fails on its cycle watchdog.

``make test`` runs seeds 1 to 8 on each variant, under 3 processor-minutes
per variant. ``make soak`` runs ``SOAK_SEEDS`` other seeds per variant
(from 1000 on, default 100) and is not part of CI. A failing seed stays in
the list of ``test_top_stress.py`` as a strict expected failure with its
reason. To run one seed, name it as a pytest item:

.. code-block:: sh

   python -m pytest -p no:cacheprovider "dv/tests/top/test_top_stress.py::test_top_stress[a-3]"

Cover points
============

A cover point is a concurrent ``cover property`` in a cover module of its
own, bound like the checker of the same unit. The cover modules of the
registers, the matcher, the reduce datapath, the resolver, the hashed index,
the transport interface and the operand mover are built into the benches
that list the checker of the same unit. ``top_cover.sv`` and ``engine_cover.sv`` are bound
to ``mdo_coe_top`` in the single-engine builds. They watch the top-level
ports and the ports of the units as they are wired inside ``mdo_coe_top``,
never the inside of a unit. Where a cover point depends on state kept in the
cover module (for example the last generation sent for each slot), its row in
the test plan says so.

Every cover point of a variant must be hit by the benches of that variant.
The FP8 points exist only in COE-A builds and the FP64, product and bitwise
points only in COE-H builds.

Most single-engine top cases of the protocol, host queue, ring and error
features do not depend on the variant and run on COE-A only.
``top/test_top_cover_h.py`` runs a selection of them on COE-H, chosen so that
each point of ``top_cover.sv`` and ``engine_cover.sv`` that the other COE-H
benches leave unhit is reached by at least one case. The cases run in a few
simulations and check their results against the model as they do on COE-A.
The cases of ``top/test_top_cover.py`` run on both variants, and the register
bench runs in full on both.

.. list-table:: Groups of ``top/test_top_cover_h.py``
   :header-rows: 1
   :widths: 12 40 48

   * - Group
     - Cases
     - Cover points that it adds on COE-H
   * - ``protocol``
     - ``stale_fin_and_fin_ack``, ``truncated_receive``,
       ``wildcard_first_sends_later``, ``any_tag_one_peer``,
       ``wildcard_abort_after_copies_left``,
       ``late_ack_after_receive_slot_reused``
     - ``c_fin_ack_after_slot_reuse``,
       ``c_ack_after_slot_reuse``, ``c_abort_truncated``,
       ``c_out_rcv_rdy_any_source``, ``c_out_rcv_rdy_any_tag``,
       ``c_out_rcv_cancel``, ``c_wildcard_before_specific``
   * - ``host``
     - ``irq_by_timer``, ``fatal_sq_read``, ``fatal_cq_write``,
       ``irq_write_error``, ``abort_64_reads``, ``counters_wr_timeouts``
     - ``c_interrupt``, ``c_interrupt_by_timer``, the three fatal causes,
       ``c_aborting_with_reads_at_limit``, ``c_abort_done_after_read_limit``,
       ``c_wr_timeout``, ``c_abort_wr_timeout``
   * - ``rings``
     - ``fetch_error``, ``rerun_epoch_wrap``, ``completion_ring_wrap``,
       ``run_timeout``
     - ``c_load_fetch_error``, ``c_epoch_rewrite``, ``c_cq_wrap``,
       ``c_cq_full``, ``c_abort_run_timeout``
   * - ``enable``
     - ``enable_cleared_with_fetched_commands``
     - ``c_enable_cleared_with_fetched``
   * - ``walk``
     - ``dr06_abort_rerun_during_long_walk``
     - ``c_vertex_4096_successors``, ``c_release_walk_4096``,
       ``c_abort_beside_running``
   * - ``stale``
     - ``stale_after_reset``, ``stale_with_new_traffic``
     - ``c_stale_incarnation``, ``c_rxd_not_outstanding``,
       ``c_fin_after_slot_reuse``
   * - ``index``
     - ``index_full_send``
     - ``c_abort_index_full``

Test plan
=========

Each row names a feature or corner case of the specification, the tests that
reach it and the cover points that show it was reached. Tests are given as
file and case. Cover points are given as file and name, and the files are in
``dv/sva``.

Ports and registers
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Tests
     - Cover points
   * - Register writes with address and data together, address first and
       data first
     - ``unit/csr/csr_tests.py`` ``write_channel_order``
     - ``csr_cover.sv`` ``c_write_together``, ``c_write_address_first``,
       ``c_write_data_first``; ``top_cover.sv`` ``c_axil_write_together``,
       ``c_axil_read``
   * - Register responses held by the host, and a read taken in the cycle in
       which a write is taken (the read returns the value before the write)
     - ``unit/csr/csr_tests.py`` ``write_channel_order``,
       ``read_response_held``, ``read_beside_write``
     - ``csr_cover.sv`` ``c_write_response_held``,
       ``c_read_response_held``, ``c_read_beside_write``
   * - A register write offered while the host holds the response of the
       write before it, as address and data together, address alone and data
       alone. Neither ready is asserted until the cycle after that response is
       taken, and the offered half is taken in that cycle.
     - ``unit/csr/csr_tests.py`` ``write_behind_response``;
       ``top/test_top.py`` ``register_write_behind_response``
     - ``csr_cover.sv`` ``c_write_behind_response_together``,
       ``c_write_behind_response_address``,
       ``c_write_behind_response_data``
   * - Table commands while the loader looks up the same table (BUSY stays
       set)
     - ``unit/csr/csr_tests.py`` ``communicator_table``, ``rank_map``
     - ``csr_cover.sv`` ``c_comm_command_behind_lookup``,
       ``c_rankmap_command_behind_lookup``
   * - 64 reads outstanding on ``m_axi``
     - ``top/test_top_host.py`` ``abort_64_reads``
     - ``top_cover.sv`` ``c_reads_at_limit``
   * - Read data of different IDs interleaved. The host memory model sends
       one beat of each due burst in turn when its ``interleave`` mode is
       set.
     - ``top/test_top_cover.py`` ``weighted_copies``;
       ``top/test_top_recv_data.py`` ``reduce_sweep``
     - ``top_cover.sv`` ``c_read_interleaved``
   * - 64 writes outstanding on ``m_axi``, with write IDs returned on B and
       taken by new bursts in the same cycles
     - ``unit/mover/mover_tests.py`` ``writes_in_flight_64``,
       ``write_tags_reused``
     - ``mover_cover.sv`` ``c_tags_all_out``, ``c_tag_return_beside_take``,
       ``c_tags_all_out_return_then_take``, ``c_two_takes``
   * - Read data held back by its client (ring fetch, loader, reduce result
       writes) while the reorder buffer's reads are in flight
     - ``unit/mover/mover_tests.py`` ``read_latency_backpressure``
     - ``mover_cover.sv`` ``c_stream_held_by_credit``,
       ``c_stream_client_holds``, ``c_read_waits_for_write``
   * - 16-beat write bursts and partial write strobes (ends of a transfer,
       completion entries, interrupt messages)
     - ``top/test_top.py`` ``load_run_rerun_unload``;
       ``top/test_top_host.py`` ``irq_by_count``
     - ``top_cover.sv`` ``c_write_burst_16``, ``c_write_partial_strobes``
   * - SLVERR and DECERR on R and B
     - ``top/test_top_host.py`` ``copy_read_errors``, ``copy_write_errors``
     - ``top_cover.sv`` ``c_read_slverr``, ``c_read_decerr``,
       ``c_write_slverr``, ``c_write_decerr``

Transport
---------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Tests
     - Cover points
   * - Work requests of each opcode
     - ``top/test_top_protocol.py`` (all cases), ``top/test_top_closure.py``
       ``put_transport_error``, ``top/test_top_cover.py``
       ``rcv_cancel_from_peer`` (a PUT beside the send)
     - ``top_cover.sv`` ``c_wr_send_inline``, ``c_wr_rdma_read``,
       ``c_wr_rdma_write``
   * - A GET split into one RDMA read per 2 KB piece of its local range and
       its data written, and a PUT as one RDMA write of its whole length,
       each against data that a predecessor wrote, beside receives and
       sends of other schedules
     - ``top/test_top_stress.py`` (all seeds)
     - ``top_cover.sv`` ``c_wr_rdma_read``, ``c_wr_rdma_write``
   * - A SEND_INLINE and its control beat accepted in either order
     - ``top/test_top_protocol.py`` ``many_transfers_heavy_backpressure``
     - ``top_cover.sv`` ``c_ctl_ahead_of_wr``, ``c_wr_ahead_of_ctl``
   * - Every tag of the control pool (64) and of the bulk pool (192)
       outstanding
     - ``unit/xport/xport_tests.py`` ``test_tag_pools``;
       ``top/test_top_cover.py`` ``bulk_tags_all_out``
     - ``xport_cover.sv`` ``c_control_tags_all_out``,
       ``c_bulk_tags_all_out``; ``top_cover.sv`` ``c_bulk_tags_all_out``
   * - A control work request taken while every bulk credit is in use
     - ``top/test_top_cover.py`` ``bulk_tags_all_out``
     - ``engine_cover.sv`` ``c_control_while_bulk_exhausted``
   * - CREDIT_LOAD while work requests are outstanding (ignored)
     - ``unit/xport/xport_tests.py`` ``test_credits``
     - ``xport_cover.sv`` ``c_credit_load_while_busy``
   * - Completions with an error status, for a tag that is not outstanding
       (dropped), and in the cycle of a new work request
     - ``unit/xport/xport_tests.py`` ``test_completion_routing``;
       ``top/test_top_errors.py`` ``reduce_transport_errors``;
       ``top/test_top_reset.py`` ``stale_after_reset``
     - ``xport_cover.sv`` ``c_completion_error``,
       ``c_completion_not_outstanding``, ``c_completion_beside_request``,
       ``c_abort_transport``; ``top_cover.sv`` ``c_cpl_error``,
       ``c_cpl_unknown_tag``
   * - Work request timeout
     - ``unit/xport/xport_tests.py`` ``test_timeout``;
       ``top/test_top_host.py`` ``counters_wr_timeouts``
     - ``xport_cover.sv`` ``c_timeout``; ``top_cover.sv``
       ``c_wr_timeout``, ``c_abort_wr_timeout``
   * - A timeout that falls due while a completion arrives in every cycle,
       reported within WR_TIMEOUT + 512 cycles with the completion beside it
       deferred, on the control, bulk and one-sided report ports
       (``xport_checker.sv`` ``a_timeout_bound``, ``a_deferred_bound``,
       ``a_timeout_not_early``)
     - ``unit/xport/xport_fault_tests.py`` ``test_timeout_beside_completions``,
       ``test_get_timeout_beside_puts``
     - ``xport_checker.sv`` ``c_defer_beside_timeout``,
       ``c_defer_beside_deferred``
   * - A reset of the transport interface with reads, completions, control
       messages and work requests in flight, and an abort of a schedule with
       a GET outstanding
     - ``unit/xport/xport_fault_tests.py`` ``test_reset_in_traffic``,
       ``test_abort_during_get``
     - None yet
   * - The open bit of each tag at the receive data gate: a first beat
       taken in exactly the cycle after its chunk opens and held in the
       cycle after it closes, the gate opened by a failed operand read, an
       aborting schedule and a timeout, the response of a timed-out read
       taken at once, and a tag reissued to a reduce read on a closed chunk
       right after its completion, its last read plain, reduce on an open
       chunk or timed out. ``xport_checker.sv`` ``a_gate_bits`` compares
       every bit with a lookup of the tag's chunk in every cycle.
     - ``unit/xport/xport_gate_tests.py`` ``test_gate_chunk_open_close``,
       ``test_gate_read_failure``, ``test_gate_aborting``,
       ``test_gate_timeout_orphan``, ``test_gate_tag_reissue``
     - ``xport_cover.sv`` ``c_bulk_tags_all_out``, ``c_timeout``
   * - Multi-beat read responses, ``s_axis_rxd_tready`` held low, and data
       beats of a tag that is not outstanding (discarded)
     - ``top/test_top_recv_data.py`` ``reduce_operand_slverr``;
       ``top/test_top_reset.py`` ``stale_after_reset``;
       ``unit/xport/xport_tests.py`` ``test_data_not_outstanding``
     - ``top_cover.sv`` ``c_rxd_multi_beat``, ``c_rxd_held``;
       ``xport_cover.sv`` ``c_data_not_outstanding``; ``engine_cover.sv``
       ``c_rxd_not_outstanding``
   * - The completion of an RDMA read in the cycle after its last beat,
       with every other bulk tag held by another schedule, so that the tag
       goes at once to a read of that schedule. The one- and two-beat reduce
       responses wait for their operands first, under W back-pressure.
     - ``top/test_top_gate.py`` ``prompt_completion_one_beat``,
       ``prompt_completion_two_beats`` (both variants)
     - ``top_cover.sv`` ``c_bulk_tags_all_out``, ``c_rxd_held``

Control messages and protocol rules
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Tests
     - Cover points
   * - Every message type sent, with RCV_RDY specific, ANY_SOURCE and
       ANY_TAG
     - ``top/test_top_protocol.py`` (all cases); ``top/test_top_wildcard.py``
       ``any_source_three_peers_at_once``, ``wildcard_first_sends_later``
     - ``top_cover.sv`` ``c_out_snd_rdy``, ``c_out_rcv_rdy_specific``,
       ``c_out_rcv_rdy_any_source``, ``c_out_rcv_rdy_any_tag``,
       ``c_out_ack``, ``c_out_fin``, ``c_out_fin_ack``, ``c_out_rcv_cancel``
   * - Every message type received, a wildcard RCV_RDY, and a message of an
       unknown TYPE (dropped). A RCV_CANCEL comes from an emulated peer whose
       ANY_SOURCE receive was answered by the engine and then started by
       another rank. The engine must announce the send again, and the send
       completes with a later receive of the peer.
     - ``top/test_top_protocol.py`` (all cases); ``top/test_top_races.py``
       ``wildcard_answer_restarted_on_fin``; ``top/test_top_cover.py``
       ``rcv_cancel_from_peer``; ``unit/xport/xport_tests.py``
       ``test_control_demux``
     - ``top_cover.sv`` ``c_in_snd_rdy``, ``c_in_rcv_rdy_specific``,
       ``c_in_rcv_rdy_wildcard``, ``c_in_ack``, ``c_in_fin``,
       ``c_in_fin_ack``, ``c_in_rcv_cancel``; ``xport_cover.sv``
       ``c_message_unknown_type``
   * - A SND_RDY or ACK that repeats the peer, send slot and generation of the
       one before it (duplicate check)
     - ``top/test_top_protocol.py`` ``duplicate_snd_rdy``,
       ``duplicate_ack_and_snd_rdy``
     - ``top_cover.sv`` ``c_repeated_announcement``
   * - Drops of announcements that find no posted operation (counter 5)
     - ``top/test_top_host.py`` ``counters_message_drops``
     - ``top_cover.sv`` ``c_unmatched_drop_send``,
       ``c_unmatched_drop_receive``
   * - Late FIN and FIN_ACK at another generation of a reused slot (dropped,
       counter 4)
     - ``top/test_top_protocol.py`` ``stale_fin_and_fin_ack``
     - ``top_cover.sv`` ``c_fin_after_slot_reuse``,
       ``c_fin_ack_after_slot_reuse``, ``c_stale_drop_send``,
       ``c_stale_drop_receive``
   * - Truncated receive
     - ``top/test_top_protocol.py`` ``truncated_receive``
     - ``top_cover.sv`` ``c_abort_truncated``
   * - A RCV_RDY from another peer than the one the rank map gives for the
       rank it names, answered by a send that a wildcard request of the
       send's own peer takes first, with list links checked after every
       commit
     - ``unit/send/test_send.py`` ``random_traffic``,
       ``random_traffic_shifted``, ``random_traffic_shifted_twice``
     - ``send_checker.sv`` ``c_take_matched``
   * - A send restarted by RCV_CANCEL, or by the FIN of another send matched
       to the same receive, keeps its posting place, so the next RCV_RDY
       takes it ahead of a send posted later (sender rule 2), on the
       envelope list and on the peer list (ANY_TAG)
     - ``unit/send/test_send.py`` ``restart_by_cancel_keeps_posting_order``,
       ``restart_by_fin_keeps_posting_order``,
       ``any_tag_restart_keeps_posting_order``, ``fin_names_other_receive``;
       ``top/test_top_races.py`` ``restart_by_cancel_keeps_posting_order``,
       ``restart_by_fin_keeps_posting_order``
     - ``top_cover.sv`` ``c_in_rcv_cancel``, ``c_in_fin``
   * - A send taken by a RCV_RDY from another peer than its own, directly or
       when a FIN hands the request on (sender rule 3, third step), is keyed
       by the requesting peer, so only that peer's RCV_CANCEL restarts it
     - ``unit/send/test_send.py`` ``cancel_keyed_by_request_peer``,
       ``reanswer_keyed_by_request_peer``; ``top/test_top_races.py``
       ``rcv_cancel_keyed_by_request_peer``,
       ``reanswer_keyed_by_request_peer``
     - ``top_cover.sv`` ``c_in_rcv_cancel``, ``c_in_rcv_rdy_wildcard``
   * - A RCV_RDY of a send's own peer, taken right behind the RCV_CANCEL of
       the peer whose request the send holds, sees the restart and takes the
       send, because messages are handled in arrival order and the rank map
       gives the rank to the RCV_RDY's peer
     - ``unit/send/test_send.py`` ``request_right_behind_cross_peer_restart``;
       ``top/test_top_races.py`` ``request_right_behind_cross_peer_restart``
     - ``top_cover.sv`` ``c_in_rcv_cancel``
   * - Under a rank map that gives a send's rank to another peer than the one
       its requests come from, ACK goes to the peer that sent the request and
       FIN_ACK to the peer that sent the FIN, and every SND_RDY goes to the
       send's own peer. The unit model checks the destination of every
       message in every case
     - ``unit/send/test_send.py`` ``reply_to_requesting_peer``,
       ``seek_meets_request_of_other_peer``, ``random_traffic``
     - ``send_checker.sv`` ``c_reply_other_peer``
   * - A send restarted by RCV_CANCEL joins its empty envelope list at once
       and seeks its place in its peer list, and a RCV_RDY of another peer
       takes it while the seek runs, which ends the seek
     - ``unit/send/test_send.py`` ``seek_meets_request_of_other_peer``
     - ``send_checker.sv`` ``c_seek_taken``
   * - A FIN that hands an ANY_TAG request on to the next send keeps every
       peer held through the wildcard answer's own chain, so a request of
       another peer right behind the FIN finds no send (checked in every
       cycle by ``send_checker.sv`` ``a_chain_all_kept``)
     - ``unit/send/test_send.py``
       ``reanswer_of_any_tag_request_holds_every_peer``
     - ``send_checker.sv`` ``c_chain_all_confirm_one``
   * - The send engine's descriptor read ahead of issue, and its free slot
       stack and pending queue behind registered ports (checked in every
       cycle by ``send_checker.sv`` ``a_desc_issued``, ``a_desc_drain``,
       ``a_desc_replay``, ``a_desc_replay_no_write``, ``a_stack_pop_free``,
       ``a_stack_push_used`` and ``a_queue_order``)
     - ``unit/send/test_send.py`` (all cases)
     - ``send_checker.sv`` ``c_desc_replay_held``

Tag matcher
-----------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Tests
     - Cover points
   * - The earlier of a specific and a wildcard receive wins, in both
       posting orders
     - ``unit/matcher/store_tests.py`` ``wildcard_before_and_after_specific``
     - ``matcher_cover.sv`` ``c_wildcard_before_specific``,
       ``c_specific_before_wildcard``
   * - Decisions for ANY_SOURCE, ANY_TAG and both, and a header that finds no
       receive
     - ``unit/matcher/store_tests.py`` ``wildcard_before_and_after_specific``,
       ``oldest_store_entry_wins``
     - ``matcher_cover.sv`` ``c_decision_any_source``,
       ``c_decision_any_tag``, ``c_decision_both_wildcards``,
       ``c_decision_none``
   * - One decision every 4 cycles
     - ``unit/matcher/matcher_tests.py`` ``back_to_back_rate``
     - ``matcher_cover.sv`` ``c_match_every_fourth_cycle``
   * - Receives in the ordered store, the store full, and a receive handed
       back
     - ``unit/matcher/store_tests.py`` ``exact_overflow_keeps_order``,
       ``full_store_handed_back``
     - ``matcher_cover.sv`` ``c_post_into_store``, ``c_store_full``,
       ``c_post_handed_back``
   * - Unposts from a bin, from the store, of a receive no longer posted,
       and beside a match
     - ``unit/matcher/matcher_tests.py`` ``unpost_positions``,
       ``churn_mixed``; ``unit/matcher/store_tests.py``
       ``store_removal_positions``
     - ``matcher_cover.sv`` ``c_unpost_from_bin``, ``c_unpost_from_store``,
       ``c_unpost_not_posted``, ``c_unpost_beside_match``
   * - A post, a match and an unpost that meet on one bin, one set or one
       receive, two or three of them at every issue offset from 4 to 9
       cycles, with and without a wildcard receive that accepts the same
       header
     - ``unit/matcher/matcher_tests.py`` ``meet_on_one_bin``,
       ``meet_on_one_set``; ``unit/matcher/store_tests.py``
       ``meet_beside_wildcard``
     - ``matcher_cover.sv`` ``c_bin_forward_gap_four``,
       ``c_bin_forward_gap_five``, ``c_record_forward_gap_four``,
       ``c_record_forward_gap_five``, ``c_issue_skipped_behind_write``

Host rings and commands
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Tests
     - Cover points
   * - LOAD, RUN, UNLOAD and ABORT taken, and a run finished
     - ``top/test_top.py`` ``load_run_rerun_unload``;
       ``top/test_top_host.py`` ``abort_handle_states``
     - ``top_cover.sv`` ``c_cmd_load``, ``c_cmd_run``, ``c_cmd_unload``,
       ``c_cmd_abort``, ``c_run_done``
   * - A load rejected by its checks, and a load whose fetch fails
     - ``top/test_top.py`` ``loader_rejections``, ``fetch_error``
     - ``top_cover.sv`` ``c_load_rejected``, ``c_load_fetch_error``
   * - 64 schedules loaded together and run from one doorbell, 16,384
       operations and 65,536 edges in all, as 64 schedules of 256 operations
       and 1,024 edges and as an uneven set
     - ``top/test_top.py`` ``capacity_64_schedules``, ``capacity_uneven``;
       ``unit/loader/loader_tests.py`` ``uniform_capacity``,
       ``uneven_capacity``
     - None yet
   * - A load refused with NO_VERTEX_SPACE, NO_EDGE_SPACE or NO_HANDLE, and
       a load that fits once an UNLOAD has released space or a handle
     - ``top/test_top.py`` ``space_exhaustion``, ``no_free_handle``
     - ``top_cover.sv`` ``c_load_rejected``
   * - Rerun without a refetch, and the counter rewrite before a run at the
       last epoch
     - ``top/test_top.py`` ``load_run_rerun_unload``, ``rerun_epoch_wrap``;
       ``unit/resolver/resolver_tb.py`` ``epoch_wrap``
     - ``top_cover.sv`` ``c_rerun_without_fetch``, ``c_epoch_rewrite``;
       ``resolver_cover.sv`` ``c_rerun``, ``c_epoch_rewrite``
   * - Completion ring wrap, and a completion written into the last free
       entry of the ring (two before CQ_HEAD)
     - ``top/test_top.py`` ``completion_ring_wrap``
     - ``top_cover.sv`` ``c_cq_wrap``; ``engine_cover.sv`` ``c_cq_full``
   * - CONTROL.ENABLE clear while commands read from the submission ring
       wait to be taken. The cover module keeps the ring index at which the
       last completed read of the ring ended.
     - ``top/test_top_ring.py`` ``enable_cleared_with_fetched_commands``
     - ``engine_cover.sv`` ``c_enable_cleared_with_fetched``
   * - Interrupt message written, and one written by the timer with fewer
       completions than COUNT. The cover module counts the CQ_TAIL advances
       since the last message.
     - ``top/test_top_host.py`` ``irq_by_count``, ``irq_by_timer``
     - ``top_cover.sv`` ``c_interrupt``; ``engine_cover.sv``
       ``c_interrupt_by_timer``
   * - Fatal errors of cause 1, 2 and 3
     - ``top/test_top_host.py`` ``fatal_sq_read``, ``fatal_cq_write``,
       ``irq_write_error``
     - ``top_cover.sv`` ``c_fatal_sq_read``, ``c_fatal_cq_write``,
       ``c_fatal_irq_write``

Execution
---------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Tests
     - Cover points
   * - Vertices with no successor and with 4,096 successors, and a walk of
       4,096 releases
     - ``unit/resolver/resolver_tb.py`` ``release_latency``;
       ``top/test_top_errors.py`` ``dr06_abort_rerun_during_long_walk``
     - ``resolver_cover.sv`` ``c_vertex_no_successor``,
       ``c_vertex_4096_successors``, ``c_release_walk_4096``;
       ``top_cover.sv`` ``c_vertex_no_successor``,
       ``c_vertex_4096_successors``, ``c_release_walk_4096``
   * - Releases and local picks of different schedules back to back
     - ``unit/resolver/resolver_tb.py`` ``update_rate``;
       ``top/test_top_closure.py`` ``ready_queue_append_while_popped``;
       ``top/test_top_cover.py`` ``weighted_copies``
     - ``resolver_cover.sv`` ``c_release_other_schedule``;
       ``top_cover.sv`` ``c_local_pick_other_schedule``
   * - Completions offered on several ports at once, and a completion taken
       beside a run start
     - ``unit/resolver/resolver_tb.py`` ``random_graphs``,
       ``completion_beside_run_start``
     - ``resolver_cover.sv`` ``c_two_completions_offered``,
       ``c_three_completions_offered``, ``c_completion_beside_run``,
       ``c_run_done``
   * - An abort that starts during a walk
     - ``unit/resolver/resolver_tb.py`` ``abort_during_wide_walk``
     - ``resolver_cover.sv`` ``c_abort_during_walk``
   * - The completion queue in first-in-first-out order through its head
       buffer, its RAM and the bypass past an empty RAM, a full head
       buffer, a full arrival buffer while the loader writes the vertex
       table, and a queue read that gives way to a write of the same bank
       (``resolver_checker.sv`` ``a_dq_in_order``)
     - ``unit/resolver/resolver_tb.py`` ``load_beside_runs``,
       ``update_rate``, ``random_graphs``
     - ``resolver_cover.sv`` ``c_span_to_ram``, ``c_span_bypass``,
       ``c_head_full``, ``c_arrival_buffer_full``, ``c_read_gives_way``
   * - Weighted round-robin. A schedule of WEIGHT 2 or more is handed two or
       more copies in a row on the mover port between copies of another
       schedule.
     - ``top/test_top_cover.py`` ``weighted_copies``
     - ``engine_cover.sv`` ``c_weighted_share``
   * - A schedule with exactly LIMIT transfers outstanding, for a LIMIT below
       4,096. The cover module counts the transfers handed to the engines
       less the completions taken by the resolver and the receives handed
       back.
     - ``top/test_top_cover.py`` ``limit_held_receives``
     - ``engine_cover.sv`` ``c_schedule_at_limit``
   * - A pick held back at its schedule's LIMIT. A send or receive starts
       within 64 cycles after a FIN or FIN_ACK that arrived while exactly
       LIMIT of them were open. The cover module counts a send as open from
       its first SND_RDY or ACK until its FIN arrives, and a receive from its
       first message until its FIN_ACK arrives. It takes LIMIT from the LOAD
       entry in the submission ring reads, and only while a single LOAD has
       been read since reset. The ports do not show whether the transfer that
       starts was ready before the FIN, so the cases release every operation
       at the start of the run.
     - ``top/test_top_cover.py`` ``limit_held_sends``,
       ``limit_held_receives``
     - ``top_cover.sv`` ``c_limit_refill_send``, ``c_limit_refill_receive``
   * - Weighted round-robin on the send, receive and RDMA ports. Three or
       more new sends, receives with a specific source or RDMA writes in a
       row go to one peer, between transfers with other peers. The ports do
       not name the schedule, so each schedule of the case has a peer of its
       own, with WEIGHT 4 and 1, and the schedule of weight 4 has a backlog
       in every class when the other's operations are released.
     - ``top/test_top_cover.py`` ``weighted_transfers``
     - ``top_cover.sv`` ``c_send_share``, ``c_receive_share``,
       ``c_rdma_share``
   * - Dispatch order by credit rounds in every class, checked pick by pick
       against the model, with the picks that a busy schedule may pass over
     - ``unit/dispatch/dispatch_tb.py`` ``weighted_round_robin``,
       ``transfer_limit``, ``equal_weights_one_pop_per_cycle``,
       ``shares_over_10000_picks``, ``longest_wait_from_ready``
     - ``dispatch_checker.sv`` ``c_round_pick``, ``c_pick_past_busy_credit``
   * - One pick per cycle with four to eight schedules of weight 1 or 4 in one
       class, and at most one pick in 4 cycles from one queue
     - ``unit/dispatch/dispatch_tb.py`` ``equal_weights_one_pop_per_cycle``,
       ``single_queue_pop_rate``
     - None yet
   * - Shares of 10,000 picks for weights 8, 1, 1, 1 and 8 and for a seeded
       random set, within 5% of the weights and within 2 W picks, and the
       longest wait of a ready schedule between picks and after it becomes
       ready, in every phase of a round
     - ``unit/dispatch/dispatch_tb.py`` ``shares_over_10000_picks``,
       ``longest_wait_from_ready``
     - None yet
   * - A read of a dispatcher RAM that is split into groups of macros
       returns the word last written at its address, whichever group holds
       it (``dispatch_checker.sv`` ``dispatch_ram_checker`` ``a_ram_read``,
       against a shadow copy of each RAM), and each output buffer counts
       as taken its waiting descriptors and the picks from P1 to P4
       (``a_places``)
     - ``unit/dispatch/test_dispatch.py`` (all cases)
     - ``dispatch_ram_checker`` ``c_ram_read``

Errors and abort
----------------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Tests
     - Cover points
   * - An abort completed with each error code
     - ``top/test_top_errors.py`` ``reduce_read_errors``,
       ``plain_write_errors``, ``reduce_transport_errors``;
       ``top/test_top_host.py`` ``counters_wr_timeouts``,
       ``abort_handle_states``; ``top/test_top.py`` ``run_timeout``;
       ``top/test_top_closure.py`` ``index_full_send``;
       ``top/test_top_protocol.py`` ``truncated_receive``
     - ``top_cover.sv`` ``c_abort_axi_read``, ``c_abort_axi_write``,
       ``c_abort_transport``, ``c_abort_wr_timeout``,
       ``c_abort_run_timeout``, ``c_abort_index_full``, ``c_abort_host``,
       ``c_abort_truncated``
   * - An abort that completes while another schedule runs on
     - ``top/test_top_errors.py`` ``reduce_read_errors``;
       ``top/test_top_stress.py`` (seeds with a fault)
     - ``top_cover.sv`` ``c_abort_beside_running``
   * - An error of a run that has ended, dropped while the next run of the
       handle runs, including one of a FIN_ACK or RCV_CANCEL that left after
       the next run was taken
     - ``top/test_top_closure.py`` ``earlier_run_errors_dropped``;
       ``top/test_top_boundary.py`` (all cases)
     - None yet
   * - A control message or RDMA read numbered with the run of its
       operation, also when it leaves after the next run of its schedule
       has started
     - ``unit/send/test_send.py`` ``fin_ack_keeps_its_run``;
       ``unit/recv/test_recv.py`` ``test_cancel_keeps_its_run``;
       ``unit/xport/test_xport.py`` ``test_run_tags``
     - ``send_checker.sv`` and ``recv_checker.sv`` ``c_ctl_earlier_run``;
       ``xport_cover.sv`` ``c_report_earlier_run``
   * - A receive slot list link written by one operation and read by the
       operation right behind it, taken from the stage 5 flops
     - ``unit/recv/test_recv.py`` ``test_piece_cutting``,
       ``test_abort_after_first_posts``, ``test_cancel_keeps_its_run``
     - ``recv_checker.sv`` ``c_next_forwarded``, ``c_prev_forwarded``
   * - The abort walk over a schedule's receive list from its registered
       pick, with list heads and tails found by slot compare and removals
       applied from stage 5, and a walk that offers a slot freed in the same
       cycle (``recv_checker.sv`` ``a_append_outside``, ``a_remove_member``,
       ``a_head_single``, ``a_tail_single``, ``a_head_own``, ``a_tail_own``,
       ``a_walk_in_list``, ``a_walk_offer_in_list``)
     - ``unit/recv/test_recv.py`` ``test_abort_walks_own_slots``,
       ``test_prefetch_limit``
     - ``recv_checker.sv`` ``c_walk_offer_freed``
   * - A read of the receive slot table or a link table that returns while
       writes asked for before it are still on their way, taken from the
       newest of them (``recv_checker.sv`` ``recv_table_checker``
       ``a_read_newest``, against a shadow copy of each table)
     - ``unit/recv/test_recv.py`` (all cases)
     - ``recv_table_checker`` ``c_newest_forwarded``,
       ``c_older_forwarded``, ``c_both_forwarded`` (counted over the three
       tables together; on the link tables alone ``c_both_forwarded`` is
       not reached)

Hashed indexes
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Tests
     - Cover points
   * - Lookups, inserts, deletes and updates, with lookups back to back
     - ``unit/hash_index/hash_index_tb.py`` ``back_to_back``, ``throughput``
     - ``hash_index_cover.sv`` ``c_lookup``, ``c_insert``, ``c_delete``,
       ``c_update``, ``c_lookups_back_to_back``
   * - A key found in bank 0, in bank 1 and in the stash, and a key not found
     - ``unit/hash_index/hash_index_tb.py`` ``churn_at_capacity``,
       ``adversarial_full``
     - ``hash_index_cover.sv`` ``c_hit_in_bank_0``, ``c_hit_in_bank_1``,
       ``c_hit_in_stash``, ``c_miss``
   * - An insert that finds no room (INDEX_FULL)
     - ``unit/hash_index/hash_index_tb.py`` ``adversarial_full``;
       ``top/test_top_closure.py`` ``index_full_send``,
       ``index_full_receive``, ``index_full_send_peer``,
       ``index_full_send_matched``
     - ``hash_index_cover.sv`` ``c_insert_full``; ``top_cover.sv``
       ``c_abort_index_full``

Reduction numerics
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Tests
     - Cover points
   * - FP8 reductions in plain and saturating mode through the engine
     - ``top/test_top_recv_data.py`` ``reduce_sweep`` (``a-E4M3``)
     - ``top_cover.sv`` ``c_reduce_fp8_plain``, ``c_reduce_fp8_saturate``
   * - FP32 NaN and subnormal inputs
     - ``unit/reduce/test_reduce.py`` ``test_reduce_pair`` (``a-FP32-SUM``,
       ``h-FP32-SUM``)
     - ``reduce_cover.sv`` ``c_fp32_nan_in``, ``c_fp32_subnormal_in``
   * - COE-H FP64 NaN and subnormal inputs, product and bitwise operators
     - ``unit/reduce/test_reduce.py`` ``test_reduce_pair`` (``h-FP64-SUM``,
       ``h-FP64-PROD``, ``h-INT64-XOR``)
     - ``reduce_cover.sv`` ``c_fp64_nan_in``, ``c_fp64_subnormal_in``,
       ``c_product``, ``c_bitwise``

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Feature
     - Tests
     - Cover points
   * - Reset with reads outstanding
     - ``top/test_top.py`` ``reset_in_mid_traffic``
     - ``top_cover.sv`` ``c_reset_with_reads_out``
   * - A FIN or FIN_ACK after a reset that names a generation of the
       earlier INCARNATION (dropped). The point also counts the accepted FIN
       and FIN_ACK of a slot taken before an INCARNATION write.
     - ``top/test_top_reset.py`` ``stale_after_reset``
     - ``engine_cover.sv`` ``c_stale_incarnation``
   * - INCARNATION written while slots are held. A send slot taken before
       the write carries the old value in the SND_RDY and ACK that it sends
       after it. An ACK that names a receive slot of the old value starts
       that receive, because the receive slot in an ACK is only a hint, and
       the FIN and FIN_ACK of these slots are accepted. Slots taken after the
       write carry the new value. The cover module follows INCARNATION from
       the writes on ``s_axil``.
     - ``top/test_top_cover.py`` ``incarnation_written_mid_run``
     - ``top_cover.sv`` ``c_snd_rdy_earlier_incarnation``,
       ``c_ack_earlier_incarnation``, ``c_ack_hint_earlier_incarnation``
   * - A register access in the first cycle after reset, and before the
       tables are clear
     - ``top/test_top_host.py`` ``reset_first_cycle_write``;
       ``unit/csr/csr_tests.py`` ``status_and_port_values``,
       ``doorbell_and_credit_load``
     - ``top_cover.sv`` ``c_access_at_release``; ``csr_cover.sv``
       ``c_access_before_ready``

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Corner case
     - Tests
     - Cover points
   * - A wildcard receive posted before a specific receive with the same tag.
       The header matches both, and the wildcard wins.
     - ``top/test_top_wildcard.py`` ``wildcard_first_sends_later``;
       ``unit/matcher/store_tests.py`` ``wildcard_before_and_after_specific``
     - ``top_cover.sv`` ``c_wildcard_before_specific``;
       ``matcher_cover.sv`` ``c_wildcard_before_specific``
   * - An acknowledgment arriving after its slot was freed and reused. The
       cover module keeps the last generation the engine sent for each
       slot, and the point is an ACK, FIN or FIN_ACK that names another one.
     - ``top/test_top_wildcard.py`` ``late_ack_after_receive_slot_reused``;
       ``top/test_top_protocol.py`` ``stale_fin_and_fin_ack``
     - ``top_cover.sv`` ``c_ack_after_slot_reuse``,
       ``c_fin_after_slot_reuse``, ``c_fin_ack_after_slot_reuse``
   * - An abort with 64 reads outstanding, and its completion. The cover
       module counts the reads outstanding on ``m_axi``.
     - ``top/test_top_host.py`` ``abort_64_reads``
     - ``top_cover.sv`` ``c_aborting_with_reads_at_limit``,
       ``c_abort_done_after_read_limit``
   * - Vertices with zero and with 4,096 successors
     - ``unit/resolver/resolver_tb.py`` ``release_latency``;
       ``top/test_top_errors.py`` ``dr06_abort_rerun_during_long_walk``
     - ``resolver_cover.sv`` ``c_vertex_no_successor``,
       ``c_vertex_4096_successors``, ``c_release_walk_4096``;
       ``top_cover.sv`` ``c_vertex_no_successor``,
       ``c_vertex_4096_successors``, ``c_release_walk_4096``
   * - FP8 overflow, NaN and subnormals. Overflow is an input pair of one
       sign whose magnitudes are each at least 256 (E4M3) or 32,768 (E5M2),
       so the sum always rounds past the largest finite value.
     - ``unit/reduce/test_reduce.py`` ``test_reduce_pair`` (``a-E4M3-SUM``,
       ``a-E5M2-SUM``); ``top/test_top_recv_data.py`` ``reduce_sweep``
       (``a-E4M3``)
     - ``reduce_cover.sv`` ``c_e4m3_nan_in``, ``c_e4m3_subnormal_in``,
       ``c_e5m2_nan_in``, ``c_e5m2_infinity_in``, ``c_e5m2_subnormal_in``,
       ``c_e4m3_overflow_to_nan``, ``c_e4m3_overflow_saturated``,
       ``c_e5m2_overflow_to_infinity``, ``c_e5m2_overflow_saturated``,
       ``c_e4m3_subnormal_out``, ``c_e5m2_subnormal_out``
   * - SLVERR in the middle of a reduction, on an operand read and on a
       result write, while reduced beats are still leaving the datapath
       (within 64 cycles of the last one)
     - ``top/test_top_recv_data.py`` ``reduce_operand_slverr``,
       ``reduce_result_slverr``
     - ``top_cover.sv`` ``c_read_slverr_mid_reduction``,
       ``c_write_slverr_mid_reduction``

Features without cover points
-----------------------------

The cover modules see only the ports of ``mdo_coe_top`` and of its units,
so the following are reached by the tests named above but have no cover
point of their own, or one that shows less than the feature.

* The operation that a pick holds back at LIMIT. ``c_limit_refill_send``
  and ``c_limit_refill_receive`` see a transfer start right after one ended
  at the limit, which a transfer released by that completion would also
  show, and ``c_schedule_at_limit`` sees the count reach the limit. The
  waiting operation itself is queued inside the dispatcher.
* The schedule of a transfer on the send, receive and RDMA ports.
  ``c_send_share``, ``c_receive_share`` and ``c_rdma_share`` follow the peer
  instead. Owed messages leave in any order, so the order at the port need
  not be the order of the picks.
* INCARNATION in a SND_RDY from a peer. Its generation names the peer's own
  slot, which the engine only echoes and compares to find a repeated
  announcement.
* The inside of the dispatcher, the send and receive engines, the mover, the
  loader, the host queue and the abort unit, which have no cover module of
  their own. Their unit benches check them against their models, and
  ``top_cover.sv`` and ``engine_cover.sv`` cover what reaches their ports.

Formal proofs
=============

``make formal`` proves the harnesses of ``dv/formal`` with SymbiYosys at
reduced sizes, which the ``# size`` lines of each ``.sby`` file set in a copy
of the RTL. Every proved property is also written as concurrent SVA in the
bound checker of its unit, so each simulation of that unit checks it at full
size.

Send slot ownership
-------------------

A send slot belongs to the post that took it from the free slot stack
(``mdo_send_stack``) until the engine frees it. Two proofs check that a slot
is handed out only while it is in the stack and not held, that a free names
a held slot that is not in the stack, and that after the clearing sweep
every slot is held or in the stack exactly once. A slot in the stack is a
RAM entry below the stored count, the top entry in flops, or a refill of the
top on its way from the RAM.

* ``send_slot_owner`` runs the whole send engine for 32 cycles from reset,
  with every input free. It uses 4 slots, 2 schedules, 1-bit communicators,
  ranks, peers and tags, and 2 sets in each hashed index. Within the bound
  a cover run reaches a free by the drain after a post and a FIN in cycle
  18, a freed slot handed out again in cycle 22 and a free by the commit
  stage in cycle 28.
* ``send_stack_owner`` proves the stack alone with 16 slots by k-induction,
  with no bound. It takes the engine's use of the stack as given, as listed
  below.

.. list-table:: Rules of the engine that ``send_stack_owner`` assumes
   :header-rows: 1
   :widths: 60 40

   * - Rule
     - Assertions in ``send_checker``
   * - The clearing sweep writes every slot once, in order, after reset,
       and then stops
     - ``a_sweep_step``, ``a_sweep_end``, ``a_init_stays``
   * - No pop or free during the sweep
     - ``a_stack_quiet``
   * - A pop only while the stack is not empty
     - ``a_stack_pop``
   * - Never a pop and a free in one cycle, and one free at a time
     - ``a_stack_push``, ``a_free_single``
   * - A free only of a held slot, and never more frees than slots held
     - ``a_free_held``, ``a_free_once``, ``a_free_push_held``
   * - Pops at least four cycles apart, so the top is refilled before the
       next pop
     - ``a_pop_phase``, ``a_stack_top_ready``

The ownership itself is checked in simulation by ``a_pop_from_stack`` and
``a_stack_held_total``, from the checker's own record of the slots in the
stack and held, not from the stack's RAM. Note that none of these checks
finds a slot that the engine keeps after its send has ended, because such a
slot still counts as held.
