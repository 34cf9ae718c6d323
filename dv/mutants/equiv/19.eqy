# Mutant 19, reset value of the copy source address

# The unit is compared at its own ports, from any state, with rst_n free.
# Until a reset, the gold registers are undefined and constrain nothing.
# After one, the mutant must match the original in every cycle at every
# output except two. mdo_mover_copy_proof masks copy_rd_addr and
# copy_rd_bytes with copy_rd_valid, because mdo_mover_read takes them only
# in a copy grant, which needs copy_rd_valid. Every other output is compared
# as it is.
#
# src_q differs until the first descriptor is taken, while remain_q and
# piece_q are zero. The source and length registers are therefore kept out
# of the cut points, every partition that reads the piece size or
# copy_rd_valid is given their logic, and all of it is proved as one
# partition by pdr.

[gold]
read_verilog -I{gold}/include {gold}/mdo_fifo.v {gold}/mdo_ram_1r1w.v {gold}/mdo_fifo_ram.v
read_verilog -I{gold}/include {gold}/mdo_mover_slice.v {gold}/mdo_mover_copy.v
read_verilog -I{gold}/include {gold}/../dv/mutants/equiv/mdo_mover_copy_proof.v
prep -top mdo_mover_copy_proof
flatten

[gate]
read_verilog -I{gate}/include {gate}/mdo_fifo.v {gate}/mdo_ram_1r1w.v {gate}/mdo_fifo_ram.v
read_verilog -I{gate}/include {gate}/mdo_mover_slice.v {gate}/mdo_mover_copy.v
read_verilog -I{gold}/include {gold}/../dv/mutants/equiv/mdo_mover_copy_proof.v
prep -top mdo_mover_copy_proof
flatten

[match *]
gold-nomatch u_copy.src_q
gold-nomatch u_copy.remain_q
gold-nomatch u_copy.room_src
gold-nomatch u_copy.room
gold-nomatch u_copy.remain_small
gold-nomatch u_copy.copy_rd_addr
gold-nomatch copy_rd_addr_raw

# Inline copy_rd_valid and the piece size wherever they are read, and prove
# every multi-bit register as one partition.
[collect *]
bind copy_rd_valid
bind u_copy.copy_rd_valid
bind u_copy.piece_q
bind u_copy.copy_rd_bytes
bind copy_rd_bytes_raw
join *

# Prove everything that reads the source or length register as one
# partition with pdr, because induction cannot prove it.
[partition *]
name cluster copy_rd_addr,u_copy.copy_done,u_copy.dst_q,u_copy.u_piece.fifo_in_data,copy_rd_bytes_raw,u_copy.piece_q

[strategy sat]
noapply mdo_mover_copy_proof.cluster
use sat
depth 1

# Merge signal-equivalent flops before pdr, so that only the source
# address is left to relate.
[strategy pdr]
use sby
engine abc scorr; pdr
