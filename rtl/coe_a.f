+incdir+include
mdo_reset_sync.v
mdo_ram_sp.v
mdo_fifo.v
mdo_rr_arb.v
mdo_csr.v
mdo_hostq.v
mdo_loader.v
mdo_resolver.v
mdo_dispatch.v
mdo_matcher.v
mdo_send.v
mdo_recv.v
mdo_xport.v
mdo_mover.v
mdo_reduce.v
mdo_abort.v
mdo_coe_top.v
