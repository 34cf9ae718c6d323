# Mutant 33, slot bits of the lookup tag of the started index

# mdo_recv_front is compared at its own ports, from any state, with rst_n
# free. Until a reset, the gold registers are undefined and constrain
# nothing. After one, the mutant must match the original in every cycle at
# every output except full_slot, which mdo_recv_front_proof masks with
# full_valid. That is the port contract, because mdo_recv writes full_slot
# into its full report FIFO only in a cycle with full_valid. full_gen is
# compared in every cycle.
#
# The response tag of the hashed index carries the request kind, a
# generation and a slot. The mutation changes only the slot bits of lookup
# tags, and those reach nothing but full_slot, which is loaded from every
# response but reported only for an insert. The tag pipeline of the index
# and full_slot are therefore kept out of the cut points and proved with
# everything that reads them by pdr.
#
# The RAMs of the index (mdo_ram_sp) are read as black boxes in both
# designs, so their read data are cut points and their inputs are compared.
# Both designs go through memory_map, because neither strategy takes a
# memory and proc turns the nibble substitution of the index hash into ROMs.

[gold]
read_verilog -I{gold}/include {gold}/mdo_fifo.v {gold}/mdo_hash_index.v {gold}/mdo_recv_front.v
read_verilog -I{gold}/include -lib {gold}/mdo_ram_sp.v
read_verilog -I{gold}/include {gold}/../dv/mutants/equiv/mdo_recv_front_proof.v
prep -top mdo_recv_front_proof
memory_map
flatten

[gate]
read_verilog -I{gate}/include {gate}/mdo_fifo.v {gate}/mdo_hash_index.v {gate}/mdo_recv_front.v
read_verilog -I{gate}/include -lib {gate}/mdo_ram_sp.v
read_verilog -I{gold}/include {gold}/../dv/mutants/equiv/mdo_recv_front_proof.v
prep -top mdo_recv_front_proof
memory_map
flatten

[match *]
gold-nomatch u_front.hix_req_tag
gold-nomatch u_front.hix_rsp_tag
gold-nomatch u_front.u_started.hix_req_tag
gold-nomatch u_front.u_started.hix_tag_s*
gold-nomatch u_front.u_started.hix_rsp_tag
gold-nomatch u_front.full_slot
gold-nomatch full_slot_raw

# Inline full_valid and the response kind wherever they are read, and
# prove every multi-bit register as one partition.
[collect *]
bind full_valid
bind u_front.full_valid
bind u_front.rsp_kind
join *

# Send the set index registers straight to pdr. Their hash logic is the
# same in both designs, which abc merges at once, while sat takes a minute.
[strategy sat]
noapply mdo_recv_front_proof.u_front.u_started.hix_set0_s1
noapply mdo_recv_front_proof.u_front.u_started.hix_set1_s1
use sat
depth 1

# Send what sat leaves, the tag pipeline and what reads it, to pdr,
# because induction cannot prove the pipeline.
[strategy pdr]
use sby
engine abc pdr
