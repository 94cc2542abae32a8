# Worst slack at each corner and the routed nets, beside the flow's reports
set report [open $::env(REPORTS_DIR)/6_checks.rpt w]

foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts $report [format "corner %s setup %.3f hold %.3f" $corner $setup $hold]
  foreach delay {max min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack -group_path_count 1]
    if {[llength $paths] == 0} continue
    set path [lindex $paths 0]
    puts $report [format "path %s %s from %s to %s slack %.3f" $corner $delay \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] [get_property $path slack]]
  }
}

# A signal net of two pins or more counts as routed once it has a wire.
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"
close $report
