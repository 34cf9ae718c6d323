# Unbounded proof of the send free slot stack by k-induction, depth 28
# size rtl/include/mdo_limits.vh MDO_SLOT_COUNT 16
# size rtl/include/mdo_limits.vh MDO_SLOT_W 4

[options]
mode prove
depth 28

[engines]
smtbmc yices

[script]
read_verilog -formal mdo_formal_const.v
read_slang -I . mdo_ram_sp.v mdo_send_stack.v mdo_send_stack_formal.sv
prep -top mdo_send_stack_formal

[files]
rtl/mdo_ram_sp.v
rtl/mdo_send_stack.v
rtl/include/mdo_limits.vh
mdo_send_stack_formal.sv
mdo_formal_const.v
