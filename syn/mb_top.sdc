# Clocks: clk 96 MHz, clk_ref 16 MHz, monitored clocks up to 200 MHz, tck_i 50 MHz.
create_clock -name clk -period 10.417 [get_ports clk]
create_clock -name clk_ref -period 62.5 [get_ports clk_ref]
create_clock -name tck -period 20.0 [get_ports tck_i]

# The large build monitors four clocks and the small build two, so only the
# monitored clock ports that exist get a clock.
set monitored_groups {}
foreach index {0 1 2 3} {
  set port [get_ports -quiet "mclk_i\[$index\]"]
  if {[llength $port] != 0} {
    create_clock -name mclk$index -period 5.0 $port
    lappend monitored_groups -group mclk$index
  }
}

# Every crossing goes through a synchronizer or a toggle handshake.
set_clock_groups -asynchronous -group {clk} -group {clk_ref} -group {tck} {*}$monitored_groups

# PORT GROUPS
# Only the clocks, the asynchronous ports and the ports of clk_ref and tck are
# named. Every other port is on clk, so that a new port is timed by default.
set clock_ports [get_ports {clk clk_ref tck_i mclk_i*}]
set async_inputs [get_ports {rst_n rst_ret_n mclk_lock_i* iso_ack_i*}]
set ref_outputs [get_ports {fallback_req_o err_n_o}]
set tck_inputs [get_ports {tms_i tdi_i}]
set tck_outputs [get_ports {tdo_o tdo_en_o}]
set jtag_async [get_ports {trst_n_i jtag_unlock_i}]

proc ports_except {ports excluded} {
  set names {}
  foreach port $excluded {
    lappend names [get_full_name $port]
  }
  set kept {}
  foreach port $ports {
    if {[lsearch -exact $names [get_full_name $port]] < 0} {
      lappend kept $port
    }
  }
  return $kept
}

set clk_inputs [ports_except [all_inputs] [concat $clock_ports $async_inputs $tck_inputs $jtag_async]]

# err_n_o stays in this list. It is the AND of the mb_flt error flop on clk
# and the clk_ref fatal flop, so it needs the delays of both clocks.
set clk_outputs [ports_except [all_outputs] [concat [get_ports fallback_req_o] $tck_outputs]]

# PORTS ON CLK
# A third of the period outside, at least 0.2 ns hold
set_input_delay -clock clk -max 3.5 $clk_inputs
set_input_delay -clock clk -min 0.2 $clk_inputs
set_output_delay -clock clk -max 3.5 $clk_outputs
set_output_delay -clock clk -min -0.2 $clk_outputs

# ASYNCHRONOUS PORTS
# Synchronized inside or read by other domains
set_input_delay -clock clk -max 0.0 $async_inputs
set_input_delay -clock clk -min 0.0 $async_inputs
set_false_path -from $async_inputs

# PORTS ON CLK_REF
# -add_delay keeps the clk delays of err_n_o.
set_output_delay -clock clk_ref -max 10.0 -add_delay $ref_outputs
set_output_delay -clock clk_ref -min -0.2 -add_delay $ref_outputs

# PORTS ON TCK
# tms_i and tdi_i are sampled at the rising edge. tdo_o and tdo_en_o leave
# flops on the falling edge and are captured outside at the next rising edge,
# so the delay stays on the rising edge and the path gets half a period.
set_input_delay -clock tck -max 6.0 $tck_inputs
set_input_delay -clock tck -min 0.2 $tck_inputs
set_output_delay -clock tck -max 4.0 $tck_outputs
set_output_delay -clock tck -min -0.2 $tck_outputs

# ASYNCHRONOUS JTAG INPUTS
# trst_n_i clears the TAP at once and is released while tms_i is high, which
# holds the controller in Test-Logic-Reset, and it reaches clk through
# mb_sync2. jtag_unlock_i is a lifecycle level that enters clk through
# mb_sync2. Neither path is timed.
set_input_delay -clock tck -max 0.0 $jtag_async
set_input_delay -clock tck -min 0.0 $jtag_async
set_false_path -from $jtag_async

set_load 0.01 [all_outputs]
