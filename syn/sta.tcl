# Setup timing of a synthesized block at the slow corner

set block $::env(MDO_BLOCK)
set netlist $::env(MDO_NETLIST)
set report_limit 20

# read libraries, netlist and constraints
# Message 1212 flags timing groups on output pins of the platform libraries.
suppress_msg 1212
foreach lib $::env(MDO_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
link_design $block
read_sdc $::env(MDO_SDC)

# The reset tree is built at placement, so before placement only data pins
# are timed and the recovery checks of the unbuffered reset are left out.
set sta_recovery_removal_checks_enabled 0

# group paths by kind, the RAM macros counting as registers
set data_inputs [all_inputs -no_clocks]
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name in2out -from $data_inputs -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]

# summary
puts "sta: $block, [llength [get_cells *]] cells, [llength [all_registers]] registers"
report_units
report_wns
report_tns
foreach group {reg2reg in2reg reg2out in2out} {
  set paths [find_timing_paths -path_group $group -path_delay max]
  if {[llength $paths] == 0} {
    puts "sta: group $group has no constrained path"
  } else {
    puts "sta: group $group worst slack [format %.1f [get_property [lindex $paths 0] slack]] ps"
  }
}

# worst path of each group, then the worst end points
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1
report_checks -path_delay max -group_path_count $report_limit -endpoint_path_count 1 \
  -format end -digits 1

# slew and capacitance limits
report_check_types -max_slew -max_capacitance -violators
