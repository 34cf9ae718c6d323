# Mutant 29, reset value of the reduce stage 1 user field

# mdo_reduce is compared at its own ports, from any state, with rst_n free,
# in both variants at once (mdo_reduce_proof holds one instance of each).
# Until a reset, the gold registers are undefined and constrain nothing.
# After one, the mutant must match the original in every cycle at every
# output except red_out_user, which mdo_reduce_proof masks with
# red_out_valid. That is the port contract, because the operand mover
# writes red_out_user into its result FIFO only in a cycle with
# red_out_valid. red_out_data is compared in every cycle.
#
# The lanes (mdo_reduce_lane_a and mdo_reduce_lane_h, with the adders and
# multipliers below them) are read as black boxes in both designs. Their
# results are cut points and their inputs are compared, so the proof covers
# the logic of mdo_reduce itself. The mutation touches no lane file.
#
# red_user_s1 to red_user_s7 differ only while the valid beside them is low,
# which no single partition can see. The user and valid pipelines are
# therefore kept out of the cut points, red_out_valid is inlined wherever
# it is read, and both pipelines are proved as one partition by pdr.

[gold]
read_verilog -I{gold}/include {gold}/mdo_reduce.v
read_verilog -I{gold}/include -lib {gold}/mdo_reduce_lane_a.v {gold}/mdo_reduce_lane_h.v
read_verilog -I{gold}/include {gold}/../dv/mutants/equiv/mdo_reduce_proof.v
prep -top mdo_reduce_proof
flatten

[gate]
read_verilog -I{gate}/include {gate}/mdo_reduce.v
read_verilog -I{gate}/include -lib {gate}/mdo_reduce_lane_a.v {gate}/mdo_reduce_lane_h.v
read_verilog -I{gold}/include {gold}/../dv/mutants/equiv/mdo_reduce_proof.v
prep -top mdo_reduce_proof
flatten

[match *]
gold-nomatch u_reduce_*.red_user_s*
gold-nomatch u_reduce_*.red_valid_s*
gold-nomatch u_reduce_*.red_out_user
gold-nomatch red_*_out_user_raw

# Inline red_out_valid wherever it is read, and prove every multi-bit
# register as one partition.
[collect *]
bind red_*_out_valid
bind u_reduce_*.red_out_valid
join *

[strategy sat]
use sat
depth 1

# Send what sat leaves, the user and valid pipelines, to pdr, because
# induction cannot prove them.
[strategy pdr]
use sby
engine abc pdr
