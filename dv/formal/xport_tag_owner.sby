# size rtl/mdo_xport_issue.v CTL_POOL 4
# size rtl/mdo_xport_issue.v BULK_POOL 4
# size rtl/mdo_xport_issue.v CTL_TAG_W 2
# size mdo_xport_issue_formal.sv CTL_POOL 4
# size mdo_xport_issue_formal.sv BULK_POOL 4

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_verilog -formal mdo_formal_const.v
read_slang -I . mdo_fifo.v mdo_xport_issue.v mdo_xport_issue_formal.sv
prep -top mdo_xport_issue_formal

[files]
rtl/mdo_fifo.v
rtl/mdo_xport_issue.v
rtl/include/mdo_limits.vh
rtl/include/mdo_formats.vh
rtl/include/mdo_msg.vh
mdo_xport_issue_formal.sv
mdo_formal_const.v
