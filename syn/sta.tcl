# Setup timing of a block at the slow corner

set block $::env(MDO_BLOCK)
set netlist $::env(MDO_NETLIST)
set report_limit 20

# read the placed database, or the netlist with MDO_PLACE=0
suppress_message STA 1212
suppress_message ORD 2056
set placed [expr {$::env(MDO_DATABASE) != ""}]
foreach lib $::env(MDO_LIBS) {
  read_liberty $lib
}
if {$placed} {
  read_db $::env(MDO_DATABASE)
} else {
  foreach lef $::env(MDO_LEFS) {
    read_lef $lef
  }
  read_verilog $netlist
  link_design $block
}
read_sdc $::env(MDO_SDC)

if {$placed} {
  # estimate wires from the placement
  # Each net is a Steiner tree over its placed pins, with the platform's
  # resistance and capacitance per layer. The reset tree and the high-fan-out
  # nets were buffered by the flow's resizer, so every pin is timed. The clock
  # is still ideal.
  source $::env(MDO_RC)
  estimate_parasitics -placement
  puts "sta: placed database, wires estimated from placement, ideal clock"
} else {
  # The reset tree is built at placement, so without placement only data pins
  # are timed and the recovery checks of the unbuffered reset are left out.
  set sta_recovery_removal_checks_enabled 0

  # The synchronized reset of the whole engine leaves its synchronizer on one
  # net to every flop, which is buffered only at placement. Its flops are
  # taken out of timing, because that net's slew would otherwise swamp every
  # data path that the reset gates.
  set reset_flops [get_cells -quiet {u_reset_sync.*}]
  if {[llength $reset_flops] > 0} {
    set_disable_timing $reset_flops
  }

  # Buffer high-fan-out nets with the flow's own repair step, so that the
  # report shows logic depth rather than unbuffered nets. The liberty files
  # have no wire load model, so the resizer's warning that it uses one is
  # empty and every wire is left with no capacitance and no delay.
  set max_fanout $::env(MDO_MAX_FANOUT)
  set_max_fanout $max_fanout [current_design]
  set cells_before [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]
  repair_design
  set cells_after [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]
  puts "sta: repair_design with a fan-out limit of $max_fanout added [expr {$cells_after - $cells_before}] cells"
  puts "sta: netlist not placed, wires have no capacitance and no delay, ideal clock"
}

# group paths by kind, the RAM macros counting as registers
set data_inputs [all_inputs -no_clocks]
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name in2out -from $data_inputs -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]

# Count leaf cells only, because the whole engine keeps its hierarchy.
set leaf_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]

# summary
puts "sta: $block, [llength $leaf_cells] cells, [llength [all_registers]] registers"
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
set paths [find_timing_paths -path_delay max -sort_by_slack]
if {[llength $paths] == 0} {
  puts "sta: worst slack over all groups, no constrained path"
} else {
  puts "sta: worst slack over all groups [format %.1f [get_property [lindex $paths 0] slack]] ps"
}

# List the paths from an input port to an output port by start and end
# port, bits of a bus together. The whole engine may have one, the operand
# gate of s_axis_rxd, whose ready depends on the tag of the offered beat.
# Any other fails the run. A single block only lists its paths.
proc port_of {pin} {
  regsub {\[[0-9]+\]$} [get_full_name $pin] {} name
  return $name
}
set in2out_ends {}
foreach path [find_timing_paths -path_group in2out -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1] {
  lappend in2out_ends [get_property $path endpoint]
}
set port_starts [dict create]
set port_ends [dict create]
foreach end $in2out_ends {
  foreach start [get_fanin -to $end -flat -startpoints_only] {
    if {[string first "/" [get_full_name $start]] >= 0 || [get_property $start direction] != "input"} {
      continue
    }
    set key [list [port_of $start] [port_of $end]]
    dict lappend port_starts $key $start
    dict lappend port_ends $key $end
  }
}
set port_pairs [dict create]
dict for {key starts} $port_starts {
  set pair [find_timing_paths -from [lsort -unique $starts] \
    -to [lsort -unique [dict get $port_ends $key]] -path_delay max]
  if {[llength $pair] > 0} {
    dict set port_pairs $key [get_property [lindex $pair 0] slack]
  } else {
    puts "sta: in2out [lindex $key 0] -> [lindex $key 1] has no timed path"
  }
}
set gate_slack ""
set stray 0
foreach key [lsort [dict keys $port_pairs]] {
  lassign $key start end
  set slack [dict get $port_pairs $key]
  if {$end == "s_axis_rxd_tready" && ($start == "s_axis_rxd_tuser" || $start == "s_axis_rxd_tvalid")} {
    if {$gate_slack == "" || $slack < $gate_slack} {
      set gate_slack $slack
    }
  } else {
    incr stray
  }
  puts [format "sta: in2out %s -> %s worst slack %.1f ps" $start $end $slack]
}
if {$gate_slack == ""} {
  puts "sta: gate path s_axis_rxd_tuser -> s_axis_rxd_tready not found"
} else {
  puts [format "sta: gate path s_axis_rxd_tuser -> s_axis_rxd_tready worst slack %.1f ps" $gate_slack]
}
set in2out_failed [expr {$block == "mdo_coe_top" && $stray > 0}]
if {$block != "mdo_coe_top"} {
  puts "sta: in2out $stray paths besides the gate, not checked for a single block"
} elseif {$in2out_failed} {
  puts "sta: in2out check failed, $stray paths besides the gate"
} else {
  puts "sta: in2out check passed, no path besides the gate"
}

# Name the unit of a pin by its first hierarchy level, which is the unit
# instance in the whole engine.
proc unit_of {name} {
  set parts [split $name "/"]
  set first [lindex $parts 0]
  if {[llength $parts] == 1} {
    return "(port)"
  }
  if {[llength $parts] == 2 && [string first "." $first] < 0} {
    return "(top)"
  }
  return [lindex [split $first "."] 0]
}

# Count the cells that a path passes through after its start point.
proc path_depth {path} {
  set depth 0
  set points [get_property $path points]
  foreach point [lrange $points 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] == "output" && [string first "/" [get_full_name $pin]] >= 0} {
      incr depth
    }
  }
  return $depth
}

# List the worst end points over every group with their units and depths.
# Paths are read out at once, because the next search frees them.
set worst {}
foreach group {reg2reg in2reg reg2out in2out} {
  foreach path [find_timing_paths -path_delay max -path_group $group \
    -group_path_count $report_limit -endpoint_path_count 1] {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    lappend worst [list [get_property $path slack] [path_depth $path] $start $end]
  }
}
set rank 0
foreach entry [lsort -real -index 0 $worst] {
  if {[incr rank] > $report_limit} {
    break
  }
  lassign $entry slack depth start end
  puts [format "sta: worst %2d %8.1f ps depth %2d %s -> %s (%s to %s)" $rank $slack $depth \
    [unit_of $start] [unit_of $end] $start $end]
}

# Summarize failing end points by unit, with the worst path of each.
set unit_count [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack -slack_max 0] {
  set end [get_full_name [get_property $path endpoint]]
  set unit [unit_of $end]
  if {[dict exists $unit_count $unit]} {
    dict incr unit_count $unit
    continue
  }
  dict set unit_count $unit 1
  set start [get_full_name [get_property $path startpoint]]
  puts [format "sta: unit %s worst %.1f ps depth %d (%s to %s)" $unit [get_property $path slack] \
    [path_depth $path] $start $end]
}
dict for {unit count} $unit_count {
  puts "sta: unit $unit has $count failing end points"
}

# Count cells, flops, RAM macros and RAM bits by unit.
proc unit_of_cell {name} {
  set first [lindex [split $name "/"] 0]
  if {$first == $name} {
    return "(top)"
  }
  return $first
}
set unit_cells [dict create]
set unit_flops [dict create]
set unit_macros [dict create]
set unit_bits [dict create]
foreach cell $leaf_cells {
  set unit [unit_of_cell [get_full_name $cell]]
  dict incr unit_cells $unit
  set ref [get_property $cell ref_name]
  if {[regexp {^fake(?:ram7|regfile)_([0-9]+)x([0-9]+)$} $ref -> words bits]} {
    dict incr unit_macros $unit
    dict incr unit_bits $unit [expr {$words * $bits}]
  }
}
foreach cell [all_registers -cells] {
  dict incr unit_flops [unit_of_cell [get_full_name $cell]]
}
puts [format "sta: %-16s %9s %8s %7s %10s" unit cells flops macros ram_bits]
foreach unit [lsort [dict keys $unit_cells]] {
  set flops [expr {[dict exists $unit_flops $unit] ? [dict get $unit_flops $unit] : 0}]
  set macros [expr {[dict exists $unit_macros $unit] ? [dict get $unit_macros $unit] : 0}]
  set bits [expr {[dict exists $unit_bits $unit] ? [dict get $unit_bits $unit] : 0}]
  puts [format "sta: %-16s %9d %8d %7d %10d" $unit [dict get $unit_cells $unit] $flops $macros $bits]
}

# worst path of each group, then the worst end points
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1
report_checks -path_delay max -group_path_count $report_limit -endpoint_path_count 1 \
  -format end -digits 1

# slew and capacitance limits
puts "sta: [sta::max_slew_violation_count] slew and [sta::max_capacitance_violation_count] capacitance violations"
report_check_types -max_slew -max_capacitance -violators

# fail the run on a stray in-to-out path, after the reports
if {$in2out_failed} {
  exit 1
}
