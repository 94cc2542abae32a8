`verilator_config

// A reset synchronizer's last stage is a flop whose output drives asynchronous resets by design.
lint_off -rule SYNCASYNCNET -file "*rtl/units/mb_rst_sync.v"
