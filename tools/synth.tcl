# Synthesis of mb_top at the slow corner: gatesyn tools/synth.tcl BUILD OUT_DIR
lassign $argv build out
file mkdir $out
set kit $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

read_liberty $kit/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_lef -tech $kit/lef/sg13g2_tech.lef
read_lef -library $kit/lef/sg13g2_stdcell.lef

# FILE LIST
switch -- $build {
  0 { set list_file rtl/mb_large.f; set clocks {clk clk_ref tck mclk0 mclk1 mclk2 mclk3} }
  1 { set list_file rtl/mb_small.f; set clocks {clk clk_ref tck mclk0 mclk1} }
  default { puts "synth: unknown build $build"; exit 1 }
}
set sources {}
set incdirs {}
set list [open $list_file]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line]} continue
  if {[string match "+incdir+*" $line]} {
    lappend incdirs -I [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $list
read_slang -top mb_top -G BUILD=$build {*}$incdirs {*}$sources
read_sdc syn/mb_top.sdc

# gatesyn builds to its own estimate of the layout, while the check below times
# ideal clocks with wires by fan-out alone. Paths that the estimate called met
# came out up to 0.9 ns late in that check, so the estimate gets a 5% late derate.
set_layout_estimate -figures {derate 0.05}

set_thread_count 2
synthesize
write_netlist $out/mb_top.v

# REPORTS
report_results
report_cell_usage
report_design_area
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt

# SETUP CHECK PER CLOCK
# A clock that is missing, or a report without a slack, fails the run like a
# negative slack does.
set defined {}
foreach clock [all_clocks] {
  lappend defined [get_name $clock]
}
set failures {}
foreach clock $clocks {
  if {[lsearch -exact $defined $clock] < 0} {
    lappend failures "clock $clock is not defined"
    continue
  }
  set report $out/timing_$clock.rpt
  report_checks -to [get_clocks $clock] -format end -path_count 20 -as_given > $report
  report_checks -to [get_clocks $clock] -format full -as_given > $out/path_$clock.rpt
  set handle [open $report]
  set text [read $handle]
  close $handle
  if {![regexp {slack (-?[0-9.]+)} $text -> slack]} {
    lappend failures "no timed path to registers of $clock"
    continue
  }

  # logic depth of the worst path: its cells less the launching register
  set handle [open $out/path_$clock.rpt]
  set path [read $handle]
  close $handle
  if {![regexp {Startpoint ([^,\s]+)} $path -> start] || ![regexp {Endpoint ([^,\s]+)} $path -> end]} {
    lappend failures "no path report for $clock"
    continue
  }
  set depth [expr {[regexp -all -line {\-> } $path] - 1}]
  puts "worst setup slack of $clock: $slack"
  puts "worst path of $clock: $start to $end, $depth cells of logic"
  if {$slack < 0} {
    lappend failures "clock $clock misses setup by [expr {-$slack}] ns"
  }
}

if {[llength $failures] != 0} {
  foreach failure $failures {
    puts "synth: build $build: $failure"
  }
  exit 1
}
puts "synth: build $build meets setup on [join $clocks {, }]"
