# Elaboration check of one variant: no latch, loop, undriven or multiply driven net

set variant $::env(MDO_VARIANT)
set filelist $::env(MDO_FILELIST)

# read and elaborate
yosys read_slang --std 1364-2005 -I rtl/include -G VARIANT=$variant --top mdo_coe_top -F $filelist
yosys hierarchy -check -top mdo_coe_top
yosys proc
yosys flatten
yosys opt_clean

# stop on structural faults, with one check pass for the report and the verdict
yosys tee -o $::env(MDO_REPORT) check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
puts "elab: variant $variant has no latch, loop, undriven or multiply driven net"
