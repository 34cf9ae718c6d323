# Mutant 7, reset value of the sweep stage 2 id

[gold]
read_verilog -I{gold}/include {gold}/mdo_xport_table.v
read_verilog -I{gold}/include -lib {gold}/mdo_xport_lvt.v
read_verilog -I{gold}/include {gold}/../dv/mutants/equiv/mdo_proof_reset.v {gold}/../dv/mutants/equiv/mdo_xport_table_proof.v
prep -top mdo_xport_table_proof
flatten

[gate]
read_verilog -I{gate}/include {gate}/mdo_xport_table.v
read_verilog -I{gate}/include -lib {gate}/mdo_xport_lvt.v
read_verilog -I{gold}/include {gold}/../dv/mutants/equiv/mdo_proof_reset.v {gold}/../dv/mutants/equiv/mdo_xport_table_proof.v
prep -top mdo_xport_table_proof
flatten

# Keep the sweep pipeline and the reset whole, because its ids may differ only while the stage is not valid.
[match *]
gold-nomatch u_reset.*
gold-nomatch proof_rst_n
gold-nomatch u_table.s2_*
gold-nomatch u_table.s3_*
gold-nomatch u_table.sweep_*

[strategy pdr]
use sby
engine abc pdr
