# size rtl/mdo_matcher_store.v ENTRY_COUNT 4

[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang -I . mdo_ram_sp.v mdo_matcher_bins.v mdo_matcher_slots.v mdo_matcher_store.v mdo_matcher.v mdo_matcher_latency_formal.sv
prep -top mdo_matcher_latency_formal

[files]
rtl/mdo_ram_sp.v
rtl/mdo_matcher_bins.v
rtl/mdo_matcher_slots.v
rtl/mdo_matcher_store.v
rtl/mdo_matcher.v
rtl/include/mdo_limits.vh
rtl/include/mdo_formats.vh
rtl/include/mdo_msg.vh
mdo_matcher_latency_formal.sv
