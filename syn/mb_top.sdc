# Clocks of the large build: clk 96 MHz, clk_ref 16 MHz, monitored clocks up to 200 MHz.
create_clock -name clk -period 10.417 [get_ports clk]
create_clock -name clk_ref -period 62.5 [get_ports clk_ref]
create_clock -name mclk0 -period 5.0 [get_ports {mclk_i[0]}]
create_clock -name mclk1 -period 5.0 [get_ports {mclk_i[1]}]
create_clock -name mclk2 -period 5.0 [get_ports {mclk_i[2]}]
create_clock -name mclk3 -period 5.0 [get_ports {mclk_i[3]}]

# Every crossing goes through a synchronizer or a toggle handshake.
set_clock_groups -asynchronous -group {clk} -group {clk_ref} -group {mclk0} -group {mclk1} -group {mclk2} -group {mclk3}

# Ports on clk: a third of the period outside, at least 0.2 ns hold.
set clk_inputs [remove_from_collection [all_inputs] [get_ports {clk clk_ref mclk_i* rst_n rst_ret_n mclk_lock_i* iso_ack_i*}]]
set_input_delay -clock clk -max 3.5 $clk_inputs
set_input_delay -clock clk -min 0.2 $clk_inputs
set clk_outputs [remove_from_collection [all_outputs] [get_ports {fallback_req_o err_n_o}]]
set_output_delay -clock clk -max 3.5 $clk_outputs
set_output_delay -clock clk -min -0.2 $clk_outputs

# Asynchronous inputs and outputs: synchronized inside or read by other domains.
set_input_delay -clock clk -max 0.0 [get_ports {rst_n rst_ret_n mclk_lock_i* iso_ack_i*}]
set_input_delay -clock clk -min 0.0 [get_ports {rst_n rst_ret_n mclk_lock_i* iso_ack_i*}]
set_false_path -from [get_ports {rst_n rst_ret_n mclk_lock_i* iso_ack_i*}]
set_output_delay -clock clk_ref -max 10.0 [get_ports {fallback_req_o err_n_o}]
set_output_delay -clock clk_ref -min -0.2 [get_ports {fallback_req_o err_n_o}]

set_load 0.01 [all_outputs]
