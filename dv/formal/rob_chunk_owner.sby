# size rtl/include/mdo_limits.vh MDO_CHUNK_COUNT 4
# size rtl/include/mdo_limits.vh MDO_CHUNK_W 2

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_verilog -formal mdo_formal_const.v
read_slang -I . mdo_ram_sp.v mdo_mover_rob.v mdo_mover_rob_formal.sv
prep -top mdo_mover_rob_formal

[files]
rtl/mdo_ram_sp.v
rtl/mdo_mover_rob.v
rtl/include/mdo_limits.vh
rtl/include/mdo_formats.vh
rtl/include/mdo_msg.vh
mdo_mover_rob_formal.sv
mdo_formal_const.v
