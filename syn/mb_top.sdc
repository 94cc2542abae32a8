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

# Ports on clk: a third of the period outside, at least 0.2 ns hold.
set clk_inputs [get_ports {post_en_i psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i* hready_i hresp_i hrdata_i* adc_done_i adc_data_i* scan_out_i* fn_valid_i* fn_we_i* fn_addr_i* fn_wdata_i* fn_wmask_i* ram_rdata_i* rts_win_i}]
set_input_delay -clock clk -max 3.5 $clk_inputs
set_input_delay -clock clk -min 0.2 $clk_inputs
set clk_outputs [get_ports {pready_o prdata_o* pslverr_o haddr_o* htrans_o* hburst_o* hsize_o* hwrite_o hprot_o* hmastlock_o hwdata_o* adc_chan_o* adc_start_o scan_in_o* scan_en_o* cg_en_o* test_mode_o* iso_req_o* clamp_o* dom_rst_n_o* fn_ready_o* fn_rvalid_o* fn_rdata_o* ram_cs_o* ram_we_o* ram_addr_o* ram_wdata_o* ram_wmask_o* rts_busy_o post_done_o post_pass_o clk_degraded_o irq_o}]
set_output_delay -clock clk -max 3.5 $clk_outputs
set_output_delay -clock clk -min -0.2 $clk_outputs

# Asynchronous inputs and outputs: synchronized inside or read by other domains.
set_input_delay -clock clk -max 0.0 [get_ports {rst_n rst_ret_n mclk_lock_i* iso_ack_i*}]
set_input_delay -clock clk -min 0.0 [get_ports {rst_n rst_ret_n mclk_lock_i* iso_ack_i*}]
set_false_path -from [get_ports {rst_n rst_ret_n mclk_lock_i* iso_ack_i*}]
set_output_delay -clock clk_ref -max 10.0 [get_ports {fallback_req_o err_n_o}]
set_output_delay -clock clk_ref -min -0.2 [get_ports {fallback_req_o err_n_o}]

# JTAG ports on tck: tms_i and tdi_i are sampled at the rising edge. tdo_o and
# tdo_en_o leave flops on the falling edge and are captured outside at the
# next rising edge, so the delay stays on the rising edge and the path gets
# half a period.
set_input_delay -clock tck -max 6.0 [get_ports {tms_i tdi_i}]
set_input_delay -clock tck -min 0.2 [get_ports {tms_i tdi_i}]
set_output_delay -clock tck -max 4.0 [get_ports {tdo_o tdo_en_o}]
set_output_delay -clock tck -min -0.2 [get_ports {tdo_o tdo_en_o}]

# trst_n_i clears the TAP at once and is released while tms_i is high, which
# holds the controller in Test-Logic-Reset, and it reaches clk through
# mb_sync2. jtag_unlock_i is a lifecycle level that enters clk through
# mb_sync2. Neither path is timed.
set_input_delay -clock tck -max 0.0 [get_ports {trst_n_i jtag_unlock_i}]
set_input_delay -clock tck -min 0.0 [get_ports {trst_n_i jtag_unlock_i}]
set_false_path -from [get_ports {trst_n_i jtag_unlock_i}]

set_load 0.01 [all_outputs]
