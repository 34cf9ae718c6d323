# Bounded proof of the whole send engine, 32 cycles from reset
# size rtl/include/mdo_limits.vh MDO_SLOT_COUNT 4
# size rtl/include/mdo_limits.vh MDO_SLOT_W 2
# size rtl/include/mdo_limits.vh MDO_SCHED_COUNT 2
# size rtl/include/mdo_limits.vh MDO_SCHED_W 1
# size rtl/include/mdo_limits.vh MDO_COMM_W 1
# size rtl/include/mdo_limits.vh MDO_RANK_W 1
# size rtl/include/mdo_limits.vh MDO_PEER_W 1
# size rtl/include/mdo_limits.vh MDO_TAG_W 1
# size rtl/mdo_hash_index.v SET_W 1
# size rtl/mdo_hash_index.v SET_COUNT 2

[options]
mode bmc
depth 32

[engines]
smtbmc yices

[script]
read_slang -I . mdo_ram_sp.v mdo_fifo.v mdo_hash_index.v mdo_send_list.v mdo_send_order.v mdo_send_issue.v mdo_send_commit.v mdo_send_drain.v mdo_send_stack.v mdo_send.v mdo_send_formal.sv
prep -top mdo_send_formal
memory_map

[files]
rtl/mdo_ram_sp.v
rtl/mdo_fifo.v
rtl/mdo_hash_index.v
rtl/mdo_send_list.v
rtl/mdo_send_order.v
rtl/mdo_send_issue.v
rtl/mdo_send_commit.v
rtl/mdo_send_drain.v
rtl/mdo_send_stack.v
rtl/mdo_send.v
rtl/include/mdo_limits.vh
rtl/include/mdo_formats.vh
rtl/include/mdo_msg.vh
mdo_send_formal.sv
