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

if {[llength [get_ports -quiet tck_i]] > 0} {
  create_clock -name tck -period 20.0 [get_ports tck_i]
  lappend groups -group tck
}

# Monitored clocks at their 200 MHz limit, one for each input bit
foreach port [get_ports -quiet mclk_i*] {
  set index 0
  regexp {\[(\d+)\]} [get_full_name $port] -> index
  create_clock -name mclk$index -period 5.0 $port
  lappend groups -group mclk$index
}

# Every crossing between these clocks goes through a two-flop synchronizer,
# a Gray-coded count or a toggle handshake (the JTAG crossing included), so
# no path between them is timed.
if {[llength $groups] > 2} {
  set_clock_groups -asynchronous {*}$groups
}

# PORT GROUPS
set async_inputs [get_ports -quiet {rst_n rst_ret_n mclk_lock_i* iso_ack_i*}]
set ref_inputs [get_ports -quiet {rst_ref_n rst_ret_ref_n}]
set ref_outputs [get_ports -quiet {clk_fatal_ref_o fallback_req_o err_n_o}]
set tck_inputs [get_ports -quiet {tms_i tdi_i}]
set tck_outputs [get_ports -quiet {tdo_o tdo_en_o}]
set jtag_async [get_ports -quiet {trst_n_i jtag_unlock_i}]

set clk_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[regexp {^(clk|clk_ref|rst_n|rst_ret_n|rst_ref_n|rst_ret_ref_n)$} $name]} continue
  if {[regexp {^(mclk_i|mclk_lock_i|iso_ack_i)(\[\d+\])?$} $name]} continue
  if {[regexp {^(tck_i|trst_n_i|tms_i|tdi_i|jtag_unlock_i)$} $name]} continue
  lappend clk_inputs $port
}

set clk_outputs {}
foreach port [all_outputs] {
  if {[regexp {^(tdo_o|tdo_en_o)$} [get_full_name $port]]} continue
  lappend clk_outputs $port
}

# PORTS ON CLK
# A third of the period outside the block, and 0.2 ns of hold
if {[llength [get_clocks -quiet clk]] > 0} {
  if {[llength $clk_inputs] > 0} {
    set_input_delay -clock clk -max 3.5 $clk_inputs
    set_input_delay -clock clk -min 0.2 $clk_inputs
  }
  if {[llength $clk_outputs] > 0} {
    set_output_delay -clock clk -max 3.5 $clk_outputs
    set_output_delay -clock clk -min -0.2 $clk_outputs
  }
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

# PORTS ON TCK
# tms_i and tdi_i are sampled at the rising edge. tdo_o and tdo_en_o leave
# flops on the falling edge and are captured outside at the next rising edge,
# so the delay stays on the rising edge and the path gets half a period.
if {[llength [get_clocks -quiet tck]] > 0} {
  if {[llength $tck_inputs] > 0} {
    set_input_delay -clock tck -max 6.0 $tck_inputs
    set_input_delay -clock tck -min 0.2 $tck_inputs
  }
  if {[llength $tck_outputs] > 0} {
    set_output_delay -clock tck -max 4.0 $tck_outputs
    set_output_delay -clock tck -min -0.2 $tck_outputs
  }
}

# ASYNCHRONOUS JTAG INPUTS
# trst_n_i clears the TAP at once and is released while tms_i is high, which
# holds the controller in Test-Logic-Reset, and it reaches clk through
# mb_sync2. jtag_unlock_i is a lifecycle level that enters clk through
# mb_sync2. Neither path is timed.
if {[llength $jtag_async] > 0 && [llength [get_clocks -quiet tck]] > 0} {
  set_input_delay -clock tck -max 0.0 $jtag_async
  set_input_delay -clock tck -min 0.0 $jtag_async
  set_false_path -from $jtag_async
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
