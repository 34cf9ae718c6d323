# Mutant 7, reset value of the sweep stage 2 id

# The unit is compared at its own ports, from any state, with rst_n free.
# Until a reset, the gold registers are undefined and constrain nothing.
# After one, the mutant must match the original in every cycle at every
# output, payloads included.
#
# Every net is a cut point except the sweep ids and the valids and strobes
# that qualify them. s2_id_q and s3_id_q differ only while their stage is not
# valid, which no single partition can see, so the partitions that read
# them are proved by pdr with the sweep control inside.
#
# The stamp table (mdo_xport_lvt) is read as a black box in both designs,
# so its read data is a cut point and its inputs are compared.

[gold]
read_verilog -I{gold}/include {gold}/mdo_xport_table.v
read_verilog -I{gold}/include -lib {gold}/mdo_xport_lvt.v
prep -top mdo_xport_table
flatten

[gate]
read_verilog -I{gate}/include {gate}/mdo_xport_table.v
read_verilog -I{gate}/include -lib {gate}/mdo_xport_lvt.v
prep -top mdo_xport_table
flatten

[match mdo_xport_table]
gold-nomatch s2_id_q
gold-nomatch s3_id_q
gold-nomatch s2_valid_q
gold-nomatch s3_valid_q
gold-nomatch s2_defer_q
gold-nomatch s3_defer_q
gold-nomatch sweep_fire
gold-nomatch sweep_read
gold-nomatch defer_fire
gold-nomatch defer_report
gold-nomatch sweep_abort
gold-nomatch sweep_done
gold-nomatch sweep_event

# prove every multi-bit register as one partition
[collect *]
join *

[strategy sat]
use sat
depth 1

# Send the partitions that hold the sweep registers straight to pdr.
# Induction cannot prove them, and any not named here still reach pdr
# after sat.
[strategy pdr]
use sby
engine abc pdr
pin mdo_xport_table.rdma_event_context
pin mdo_xport_table.rdma_event_error
pin mdo_xport_table.rdma_event_valid
pin mdo_xport_table.s1_tag_q
pin mdo_xport_table.s1_valid_q
pin mdo_xport_table.s2_age_q
pin mdo_xport_table.s2_owner_q
pin mdo_xport_table.s2_sched_q
pin mdo_xport_table.s2_tag_q
pin mdo_xport_table.s3_owner_q
pin mdo_xport_table.s3_sched_q
pin mdo_xport_table.s3_tag_q
pin mdo_xport_table.sweep_read
pin mdo_xport_table.sweep_tag_q
pin mdo_xport_table.table_orphan
pin mdo_xport_table.xp_abort_error
pin mdo_xport_table.xp_abort_sched
pin mdo_xport_table.xp_abort_valid
pin mdo_xport_table.xp_cnt_timeout
pin mdo_xport_table.xp_rcv_rd_done_chunk
pin mdo_xport_table.xp_rcv_rd_done_error
pin mdo_xport_table.xp_rcv_rd_done_forwarded
pin mdo_xport_table.xp_rcv_rd_done_slot
pin mdo_xport_table.xp_rcv_rd_done_valid
