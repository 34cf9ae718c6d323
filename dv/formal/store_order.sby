# size rtl/mdo_matcher_store.v ENTRY_COUNT 8
# size mdo_matcher_store_formal.sv ENTRY_COUNT 8
# size rtl/include/mdo_limits.vh MDO_SLOT_W 3
# size rtl/include/mdo_limits.vh MDO_COMM_W 1
# size rtl/include/mdo_limits.vh MDO_RANK_W 2
# size rtl/include/mdo_limits.vh MDO_TAG_W 2

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_verilog -formal mdo_formal_const.v
read_slang -I . mdo_matcher_store.v mdo_matcher_store_formal.sv
prep -top mdo_matcher_store_formal

[files]
rtl/mdo_matcher_store.v
rtl/include/mdo_limits.vh
mdo_matcher_store_formal.sv
mdo_formal_const.v
