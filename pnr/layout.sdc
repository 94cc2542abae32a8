# CLOCKS
# A clock is made only where the block has its port, so that the whole design
# and each of its units read this one file.
set groups {}

if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period 10.417 [get_ports clk]
  lappend groups -group clk
}

if {[llength [get_ports -quiet clk_ref]] > 0} {
  create_clock -name clk_ref -period 62.5 [get_ports clk_ref]
  lappend groups -group clk_ref
}

# Monitored clocks at their 200 MHz limit, one for each input bit
foreach port [get_ports -quiet mclk_i*] {
  set index 0
  regexp {\[(\d+)\]} [get_full_name $port] -> index
  create_clock -name mclk$index -period 5.0 $port
  lappend groups -group mclk$index
}

# Every crossing between these clocks goes through a two-flop synchronizer,
# a Gray-coded count or a toggle handshake, so no path between them is timed.
if {[llength $groups] > 2} {
  set_clock_groups -asynchronous {*}$groups
}

# PORT GROUPS
set async_inputs [get_ports -quiet {rst_n rst_ret_n mclk_lock_i* iso_ack_i*}]
set ref_inputs [get_ports -quiet {rst_ref_n rst_ret_ref_n}]
set ref_outputs [get_ports -quiet {clk_fatal_ref_o fallback_req_o err_n_o}]

set clk_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[regexp {^(clk|clk_ref|rst_n|rst_ret_n|rst_ref_n|rst_ret_ref_n)$} $name]} continue
  if {[regexp {^(mclk_i|mclk_lock_i|iso_ack_i)(\[\d+\])?$} $name]} continue
  lappend clk_inputs $port
}

# PORTS ON CLK
# A third of the period outside the block, and 0.2 ns of hold
if {[llength [get_clocks -quiet clk]] > 0} {
  if {[llength $clk_inputs] > 0} {
    set_input_delay -clock clk -max 3.5 $clk_inputs
    set_input_delay -clock clk -min 0.2 $clk_inputs
  }
  set_output_delay -clock clk -max 3.5 [all_outputs]
  set_output_delay -clock clk -min -0.2 [all_outputs]
}

# PORTS ON CLK_REF
# These outputs keep the clk delays above as well, because err_n_o joins
# logic of both domains.
if {[llength [get_clocks -quiet clk_ref]] > 0} {
  if {[llength $ref_inputs] > 0} {
    set_input_delay -clock clk_ref -max 10.0 $ref_inputs
    set_input_delay -clock clk_ref -min 0.2 $ref_inputs
  }
  if {[llength $ref_outputs] > 0} {
    set_output_delay -clock clk_ref -max 10.0 -add_delay $ref_outputs
    set_output_delay -clock clk_ref -min -0.2 -add_delay $ref_outputs
  }
}

# ASYNCHRONOUS INPUTS
# Resets, lock flags and isolation acknowledges arrive at any time and each
# enters through a two-flop synchronizer, so their paths are not timed. They
# still carry both delays, so that no port is left without one.
if {[llength $async_inputs] > 0 && [llength [get_clocks -quiet clk]] > 0} {
  set_input_delay -clock clk -max 0.0 $async_inputs
  set_input_delay -clock clk -min 0.0 $async_inputs
  set_false_path -from $async_inputs
}

set_load 0.01 [all_outputs]
