# Slack by corner and unrouted nets

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]

# Report each corner on its own line, because the flow's own report gives
# only the worst slack over both corners.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::format_time [sta::worst_slack_scene $scene $min_max] 1]
    set failing 0
    foreach path [find_timing_paths -scenes $corner -path_delay $min_max -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1] {
      if {[get_property $path slack] < 0} {
        incr failing
      }
    }
    set line "corner $corner $check worst_slack $slack failing_endpoints $failing"
    puts $report $line
    puts "pnr: $line"
  }
}

# count signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
puts "pnr: unrouted_nets $unrouted"
close $report
