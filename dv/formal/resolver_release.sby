# size rtl/include/mdo_limits.vh MDO_VERTEX_PHYS 16
# size rtl/include/mdo_limits.vh MDO_VERTEX_W 4
# size rtl/include/mdo_limits.vh MDO_COUNTER_BANKS 4
# size rtl/include/mdo_limits.vh MDO_COUNTER_BANK_W 2
# size rtl/include/mdo_limits.vh MDO_INDEG_W 3
# size rtl/include/mdo_limits.vh MDO_EPOCH_W 2
# size rtl/include/mdo_limits.vh MDO_SCHED_COUNT 2
# size rtl/include/mdo_limits.vh MDO_SCHED_W 1

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_verilog -formal mdo_formal_const.v
read_slang -I . mdo_ram_sp.v mdo_resolver_bank.v mdo_resolver_count.v mdo_resolver_count_formal.sv
prep -top mdo_resolver_count_formal

[files]
rtl/mdo_ram_sp.v
rtl/mdo_resolver_bank.v
rtl/mdo_resolver_count.v
rtl/include/mdo_limits.vh
mdo_resolver_count_formal.sv
mdo_formal_const.v
