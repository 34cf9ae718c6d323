+incdir+include
mdo_reset_sync.v
mdo_ram_sp.v
mdo_ram_1r1w.v
mdo_fifo.v
mdo_fifo_ram.v
mdo_rr_arb.v
mdo_hash_index.v
mdo_csr.v
mdo_hostq_fetch.v
mdo_hostq_cpl.v
mdo_hostq.v
mdo_loader_blocks.v
mdo_loader_fetch.v
mdo_loader_vertex.v
mdo_loader_edge.v
mdo_loader_header.v
mdo_loader_items.v
mdo_loader_sched.v
mdo_loader.v
mdo_resolver_bank.v
mdo_resolver_count.v
mdo_resolver_walk.v
mdo_resolver_cplq.v
mdo_resolver.v
mdo_dispatch_ram.v
mdo_dispatch_back.v
mdo_dispatch_cand.v
mdo_dispatch_limit.v
mdo_dispatch.v
mdo_matcher_bins.v
mdo_matcher_slots.v
mdo_matcher_store.v
mdo_matcher.v
mdo_send_list.v
mdo_send_order.v
mdo_send_issue.v
mdo_send_commit.v
mdo_send_drain.v
mdo_send_stack.v
mdo_send.v
mdo_recv_table.v
mdo_recv_queue.v
mdo_recv_stack.v
mdo_recv_front.v
mdo_recv_issue.v
mdo_recv_prefetch.v
mdo_recv_update.v
mdo_recv_list.v
mdo_recv_xfer.v
mdo_recv_out.v
mdo_recv.v
mdo_xport_lvt.v
mdo_xport_issue.v
mdo_xport_table.v
mdo_xport_rxd.v
mdo_xport_inbox.v
mdo_xport_rdma.v
mdo_xport.v
mdo_mover_slice.v
mdo_mover_rob.v
mdo_mover_stream.v
mdo_mover_read.v
mdo_mover_copy.v
mdo_mover_rxd.v
mdo_mover_write.v
mdo_mover.v
mdo_fp_add.v
mdo_fp_mul_round.v
mdo_int_mul.v
mdo_fp_mul.v
mdo_reduce_minmax.v
mdo_reduce_half.v
mdo_reduce_quarter.v
mdo_reduce_lane_a.v
mdo_reduce_lane_h.v
mdo_reduce.v
mdo_abort.v
mdo_coe_top.v
