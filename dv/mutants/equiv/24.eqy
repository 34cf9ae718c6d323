# Mutant 24, narrow lane rounding select

[gold]
read_verilog {gold}/mdo_fp_add.v {gold}/mdo_reduce_lane_a.v
prep -top mdo_reduce_lane_a

[gate]
read_verilog {gate}/mdo_fp_add.v {gate}/mdo_reduce_lane_a.v
prep -top mdo_reduce_lane_a

[strategy sat]
use sat
depth 5
