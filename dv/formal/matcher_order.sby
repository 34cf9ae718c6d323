# size rtl/mdo_matcher.v SET_W 2
# size rtl/mdo_matcher_bins.v SET_W 2
# size rtl/mdo_matcher_bins.v SET_COUNT 4
# size rtl/mdo_matcher_slots.v SET_W 2
# size rtl/mdo_matcher_store.v ENTRY_COUNT 4
# size rtl/include/mdo_limits.vh MDO_SLOT_COUNT 8
# size rtl/include/mdo_limits.vh MDO_SLOT_W 3
# size rtl/include/mdo_limits.vh MDO_COMM_COUNT 2
# size rtl/include/mdo_limits.vh MDO_COMM_W 1
# size rtl/include/mdo_limits.vh MDO_RANK_W 2
# size rtl/include/mdo_limits.vh MDO_TAG_W 2

[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal mdo_formal_const.v
read_slang -I . mdo_ram_sp.v mdo_matcher_bins.v mdo_matcher_slots.v mdo_matcher_store.v mdo_matcher.v mdo_matcher_order_formal.sv
prep -top mdo_matcher_order_formal

[files]
rtl/mdo_ram_sp.v
rtl/mdo_matcher_bins.v
rtl/mdo_matcher_slots.v
rtl/mdo_matcher_store.v
rtl/mdo_matcher.v
rtl/include/mdo_limits.vh
rtl/include/mdo_formats.vh
rtl/include/mdo_msg.vh
mdo_matcher_order_formal.sv
mdo_formal_const.v
