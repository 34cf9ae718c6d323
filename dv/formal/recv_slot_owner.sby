# size rtl/include/mdo_limits.vh MDO_SLOT_COUNT 16
# size rtl/include/mdo_limits.vh MDO_SLOT_W 4

[options]
mode prove
depth 28

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal mdo_formal_const.v
read_slang -I . mdo_ram_sp.v mdo_recv_stack.v mdo_recv_stack_formal.sv
prep -top mdo_recv_stack_formal

[files]
rtl/mdo_ram_sp.v
rtl/mdo_recv_stack.v
rtl/include/mdo_limits.vh
mdo_recv_stack_formal.sv
mdo_formal_const.v
