# Synthesis of one layout block:
#   gatesyn tools/layout_synth.tcl TOP BUILD OUT_DIR [NAME=VALUE ..]
# TOP is mb_top, built at BUILD, or a unit, which keeps its own parameter
# defaults (those of the large build) but for the NAME=VALUE words.
set argv [lassign $argv top build out]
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

# The flow refuses a memory over 4,096 bits, so the same limit stops here.
set_memory_limit 4096
set params {}
if {$top eq "mb_top"} { lappend params -G BUILD=$build }
foreach word $argv { lappend params -G $word }
read_slang -top $top {*}$params {*}$incdirs {*}$sources
set_thread_count 4

# Registers keep the value of the source, which the equivalence check needs.
set_design_rules -same_polarity
read_sdc pnr/layout.sdc

synthesize -stages $out/stages
write_netlist $out/$top.v

# REPORTS
report_results
report_cell_usage
report_design_area
