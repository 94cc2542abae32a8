# Synthesis of mb_top at the slow corner: gatesyn tools/synth.tcl BUILD OUT_DIR
lassign $argv build out
file mkdir $out
set kit $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

read_liberty $kit/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_lef -tech $kit/lef/sg13g2_tech.lef
read_lef -library $kit/lef/sg13g2_stdcell.lef

# FILE LIST
set sources {}
set incdirs {}
set list [open rtl/mb_large.f]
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

set_thread_count 2
synthesize
write_netlist $out/mb_top.v

# REPORTS
report_results
report_cell_usage
report_design_area
foreach clock {clk clk_ref mclk0 mclk1 mclk2 mclk3} {
  puts "worst path to registers of $clock"
  report_checks -to [get_clocks $clock] -format end -path_count 1
}
